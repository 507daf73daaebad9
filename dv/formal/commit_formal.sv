// Commit engine proof harness

module commit_formal #(
    parameter int unsigned NumStreams = 2,
    parameter int unsigned MaxLog2N   = 8,
    parameter bit          BeamEnable = 1'b1
) (
    input logic                                          clk,
    input logic                                          time_locked,
    input logic                                          time_slot,
    input logic               [                   15:0] time_count,
    input logic                                          cmd_valid,
    input logic                                          cmd_cancel,
    input logic               [ebc_pkg::MaxStreams+ebc_pkg::NumBeams-1:0] cmd_targets,
    input logic               [                   15:0] cmd_count_free,
    input logic                                          relock,
    input ebc_pkg::log2n_t    [            NumStreams-1:0] log2n_active,
    input ebc_pkg::log2n_t    [            NumStreams-1:0] log2n_shadow,
    input logic               [            NumStreams-1:0] enable_active,
    input logic               [            NumStreams-1:0] enable_shadow
);

  import ebc_pkg::*;

  localparam int unsigned NumTargets = MaxStreams + NumBeams;
  localparam int unsigned WideWidth = CountWidth + 1;
  localparam logic [WideWidth-1:0] ArmGuard = WideWidth'(1024);
  localparam logic [WideWidth-1:0] CancelMargin = WideWidth'(256);
  localparam logic [WideWidth-1:0] DrainSamples = WideWidth'(8) << MaxLog2N;

  typedef logic [WideWidth-1:0] wide_t;

  timebase_t                        time_base;
  count_t                           cmd_count;
  logic                             started_q = 1'b0;
  logic                             rst_n;
  logic                             busy;
  logic            [           4:0] result;
  logic                             reject;
  logic                             landed;
  logic                             relock_ok;
  logic                             relock_ok_q = 1'b0;
  logic                             landing_near;
  logic            [NumTargets-1:0] active;
  logic            [NumTargets-1:0] armed;
  logic            [NumTargets-1:0] draining;
  logic            [NumTargets-1:0] locked;
  logic            [NumTargets-1:0] release_pulse;
  count_t          [NumTargets-1:0] at;

  logic            [           3:0] check_q;
  logic                             cmd_cancel_q;
  logic            [NumTargets-1:0] cmd_targets_q;
  count_t                           cmd_count_q;
  count_t                           cmd_time_q;
  logic                             cmd_locked_q;
  log2n_t          [NumStreams-1:0] log2n_active_q;
  log2n_t          [NumStreams-1:0] log2n_shadow_q;
  logic                             decide;
  logic            [NumTargets-1:0] match;
  logic            [NumTargets-1:0] exists;
  logic                             stream_align_bad;
  logic            [           3:0] expected_reason;
  logic                             expected_valid_q;
  logic            [           4:0] expected_result_q;
  logic            [NumTargets-1:0] expected_armed;
  logic            [NumTargets-1:0] model_armed_q;
  logic            [NumTargets-1:0] model_lock_q;
  logic            [NumTargets-1:0] model_lock;
  logic            [NumTargets-1:0] armed_before_q;
  logic            [NumTargets-1:0] draining_before_q;
  count_t          [NumTargets-1:0] at_before_q;
  logic            [NumTargets-1:0] accepted_targets_q;
  count_t          [           2:0] time_delay_q;
  logic            [NumTargets-1:0] reached_q;
  logic            [NumTargets-1:0] pending;
  logic                             two_pending;
  logic            [NumTargets-1:0] newest_q;
  logic            [           1:0] decided_q;
  logic                             copied_q;
  logic            [NumTargets-1:0] armed_last_q;
  logic            [           2:0] time_ready_q;
  wide_t                            limit;
  count_t                           drain;

  // Spread 16 free bits over a count: bits 12:0 and 33:32 are free and one
  // bit fills 31:13. Counts then sit on both sides of the 2^13 beam boundary
  // and of the 2^32 carry between the compare halves, and the solver keeps
  // only 16 bits of each count.
  function automatic count_t spread(logic [15:0] free);
    return {30'd0, free[15:14], {19{free[13]}}, free[12:0]};
  endfunction

  function automatic logic spread_form(count_t count);
    return count[63:34] == '0 && (count[31:13] == '0 || count[31:13] == '1);
  endfunction

  assign time_base = '{locked: time_locked, slot: time_slot, count: spread(time_count)};
  assign cmd_count = spread(cmd_count_free);

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  ebc_commit #(
      .NumStreams(NumStreams),
      .MaxLog2N  (MaxLog2N),
      .BeamEnable(BeamEnable)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .time_i         (time_base),
      .cmd_valid_i    (cmd_valid),
      .cmd_cancel_i   (cmd_cancel),
      .cmd_targets_i  (cmd_targets),
      .cmd_count_i    (cmd_count),
      .ram_ready_i    (1'b1),
      .table_empty_i  (1'b1),
      .relock_i       (relock),
      .log2n_active_i (log2n_active),
      .log2n_shadow_i (log2n_shadow),
      .busy_o         (busy),
      .result_o       (result),
      .reject_o       (reject),
      .landed_o       (landed),
      .landing_near_o (landing_near),
      .active_o       (active),
      .armed_o        (armed),
      .draining_o     (draining),
      .locked_o       (locked),
      .release_o      (release_pulse),
      .at_o           (at)
  );

  // Allow a relock as the control block does
  assign relock_ok = enable_active == '0 && !landing_near &&
      (armed[NumStreams-1:0] & (enable_active ^ enable_shadow)) == '0;

  // Keep the rule of the cycle before, because the control block decides a relock in the
  // cycle that commits the write and the pulse reaches the engine a cycle later
  always_ff @(posedge clk) relock_ok_q <= relock_ok;

  // Follow the control block's rules: one check at a time, a relock only when
  // allowed, and bank lengths in range that hold during a check. A command is
  // committed in every cycle that the engine takes one, so that the bounded
  // depth holds as many commands as it can.
  always_comb begin
    if (started_q) begin
      for (int s = 0; s < int'(NumStreams); s++) begin
        assume (log2n_active[s] >= log2n_t'(Log2NMin) && log2n_active[s] <= log2n_t'(MaxLog2N));
        assume (log2n_shadow[s] >= log2n_t'(Log2NMin) && log2n_shadow[s] <= log2n_t'(MaxLog2N));
      end
      assume (cmd_valid == !busy);
      assume (!relock || (!busy && (relock_ok || relock_ok_q)));
      assume (!busy || (log2n_active == log2n_active_q && log2n_shadow == log2n_shadow_q));
    end
  end

  // Record the command and the time base of its commit cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= '0;
      cmd_cancel_q <= 1'b0;
      cmd_targets_q <= '0;
      cmd_count_q <= '0;
      cmd_time_q <= '0;
      cmd_locked_q <= 1'b0;
      log2n_active_q <= '0;
      log2n_shadow_q <= '0;
    end else begin
      check_q <= {check_q[2:0], cmd_valid};
      if (cmd_valid) begin
        cmd_cancel_q <= cmd_cancel;
        cmd_targets_q <= cmd_targets;
        cmd_count_q <= cmd_count;
        cmd_time_q <= time_base.count;
        cmd_locked_q <= time_base.locked;
        log2n_active_q <= log2n_active;
        log2n_shadow_q <= log2n_shadow;
      end
    end
  end

  // Apply the arm rules to the arm state of the decide cycle
  assign decide = check_q[3];

  always_comb begin
    exists = '0;
    for (int s = 0; s < int'(NumStreams); s++) begin
      exists[s] = 1'b1;
    end
    for (int b = 0; b < int'(NumBeams); b++) begin
      exists[MaxStreams+b] = BeamEnable;
    end

    for (int t = 0; t < int'(NumTargets); t++) begin
      match[t] = armed[t] && at[t] == cmd_count_q;
    end

    stream_align_bad = 1'b0;
    for (int s = 0; s < int'(NumStreams); s++) begin
      if (cmd_targets_q[s] && (cmd_count_q[8:0] != '0 ||
          (cmd_count_q & ((count_t'(1) << log2n_active_q[s]) - 1)) != '0 ||
          (cmd_count_q & ((count_t'(1) << log2n_shadow_q[s]) - 1)) != '0)) begin
        stream_align_bad = 1'b1;
      end
    end

    expected_reason = 4'd0;
    if (cmd_cancel_q) begin
      if (match == '0) begin
        expected_reason = 4'd8;
      end else if (wide_t'(cmd_count_q) <= wide_t'(cmd_time_q) + CancelMargin) begin
        expected_reason = 4'd9;
      end
    end else if (!cmd_locked_q) begin
      expected_reason = 4'd1;
    end else if (cmd_targets_q == '0 || (cmd_targets_q & ~exists) != '0) begin
      expected_reason = 4'd2;
    end else if (wide_t'(cmd_count_q) <= wide_t'(cmd_time_q) + ArmGuard) begin
      expected_reason = 4'd3;
    end else if ((cmd_targets_q & armed) != '0) begin
      expected_reason = 4'd4;
    end else if ((match & ~draining) != '0) begin
      expected_reason = 4'd5;
    end else if (cmd_targets_q[NumTargets-1:MaxStreams] != '0 && cmd_count_q[12:0] != '0) begin
      expected_reason = 4'd6;
    end else if (stream_align_bad) begin
      expected_reason = 4'd7;
    end
  end

  // Keep a model of the arm state and the locks
  always_comb begin
    expected_armed = model_armed_q & ~release_pulse;
    if (relock) begin
      expected_armed = '0;
    end else if (decide && expected_reason == 4'd0) begin
      expected_armed = cmd_cancel_q ? expected_armed & ~match : expected_armed | cmd_targets_q;
    end
    model_lock = model_armed_q | model_lock_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_valid_q <= 1'b0;
      expected_result_q <= '0;
      model_armed_q <= '0;
      model_lock_q <= '0;
      armed_before_q <= '0;
      newest_q <= '0;
      decided_q <= '0;
      copied_q <= 1'b0;
      draining_before_q <= '0;
      at_before_q <= '0;
      accepted_targets_q <= '0;
      armed_last_q <= '0;
      time_ready_q <= '0;
    end else begin
      expected_valid_q <= decide;
      if (decide) begin
        expected_result_q <= {cmd_cancel_q, expected_reason};
      end
      model_armed_q <= expected_armed;
      if (cmd_valid && !cmd_cancel) begin
        model_lock_q <= cmd_targets;
      end else if (decide) begin
        model_lock_q <= '0;
      end
      armed_before_q <= armed & ~release_pulse;
      if (decide && !cmd_cancel_q && expected_reason == 4'd0) begin
        newest_q <= cmd_targets_q;
      end
      if (decide && decided_q != 2'd3) begin
        decided_q <= decided_q + 1'b1;
      end
      if (release_pulse != '0) begin
        copied_q <= 1'b1;
      end
      draining_before_q <= draining;
      at_before_q <= at;
      accepted_targets_q <= decide && !cmd_cancel_q && expected_reason == 4'd0 ? cmd_targets_q : '0;
      armed_last_q <= armed;
      time_ready_q <= {time_ready_q[1:0], 1'b1};
    end
  end

  // Delay the time base to the compare that uses it
  always_ff @(posedge clk) begin
    time_delay_q[0] <= time_base.count;
    time_delay_q[1] <= time_delay_q[0];
    time_delay_q[2] <= time_delay_q[1];
    for (int t = 0; t < int'(NumTargets); t++) begin
      reached_q[t] <= wide_t'(time_delay_q[2]) >= wide_t'(at[t]);
    end
  end

  always_comb begin
    if (started_q) begin
      // Tie the check pipeline to the recorded command
      assert ((check_q & (check_q - 1'b1)) == '0);
      assert (check_q[0] == dut.cmd_q.valid && check_q[1] == dut.one_q.valid);
      assert (check_q[2] == dut.two_q.valid && check_q[3] == dut.three_q.valid);
      assert (model_lock_q == (check_q != '0 && !cmd_cancel_q ? cmd_targets_q : '0));
      if (check_q[0]) begin
        assert (dut.cmd_q.cancel == cmd_cancel_q && dut.cmd_q.targets == cmd_targets_q);
        assert (dut.cmd_q.count == cmd_count_q && dut.cmd_q.time_count == cmd_time_q);
        assert (dut.cmd_q.locked == cmd_locked_q);
      end
      if (check_q[1]) begin
        assert (dut.one_q.cancel == cmd_cancel_q && dut.one_q.targets == cmd_targets_q);
        assert (dut.count_one_q == cmd_count_q);
      end
      if (check_q[2]) begin
        assert (dut.two_q.cancel == cmd_cancel_q && dut.two_q.targets == cmd_targets_q);
        assert (dut.count_two_q == cmd_count_q);
      end
      if (check_q[3]) begin
        assert (dut.three_q.cancel == cmd_cancel_q && dut.three_q.targets == cmd_targets_q);
        assert (dut.count_three_q == cmd_count_q);
      end

      // Check the result of every command
      if (expected_valid_q) begin
        assert (result == expected_result_q);
        assert (reject == (expected_result_q[3:0] != 4'd0));
      end

      // Check an accepted arm takes its count and a refused one changes nothing
      assert (armed == model_armed_q);
      for (int t = 0; t < int'(NumTargets); t++) begin
        if (accepted_targets_q[t]) begin
          assert (at[t] == cmd_count_q);
        end else if (armed_before_q[t]) begin
          assert (at[t] == at_before_q[t]);
        end
      end

      // Check each lock covers the check and the arm up to its copy
      assert (locked == model_lock);

      // Check a target lands at its count and is copied 8 Nmax later
      for (int t = 0; t < int'(NumTargets); t++) begin
        if (draining[t] && !draining_before_q[t]) begin
          assert (reached_q[t]);
        end
        if (release_pulse[t]) begin
          assert (draining[t] &&
                  wide_t'(time_delay_q[2]) >= wide_t'(at[t]) + DrainSamples);
        end
      end
    end
  end

  // Strengthen the induction with the state that the engine keeps
  assign limit = wide_t'(cmd_time_q) + (cmd_cancel_q ? CancelMargin : ArmGuard);
  assign drain = time_delay_q[2] - count_t'(DrainSamples);

  always_comb begin
    if (started_q) begin
      // Keep every count in the spread form
      assert (spread_form(cmd_count_q) && spread_form(cmd_time_q));
      for (int t = 0; t < int'(NumTargets); t++) begin
        assert (spread_form(at[t]) && spread_form(at_before_q[t]));
      end

      // Tie the stage results to the recorded command and the arm counts
      if (check_q[1]) begin
        assert (dut.one_q.count_high == cmd_count_q[63:32]);
        assert (dut.one_q.count_low == cmd_count_q[31:0]);
        assert (dut.one_q.time_high == cmd_time_q[63:32]);
        assert ({dut.one_q.limit_carry, dut.one_q.limit_low} == 33'(cmd_time_q[31:0]) +
                33'(cmd_cancel_q ? CancelMargin : ArmGuard));
        for (int t = 0; t < int'(NumTargets); t++) begin
          assert (dut.one_q.match_low[t] == (cmd_count_q[31:0] == at[t][31:0]));
          assert (dut.one_q.match_high[t] == (cmd_count_q[63:32] == at[t][63:32]));
        end
        assert (dut.one_q.unlocked == !cmd_locked_q);
        assert (dut.one_q.targets_bad == (cmd_targets_q == '0 || (cmd_targets_q & ~exists) != '0));
        assert (dut.one_q.beam_align_bad == (cmd_targets_q[NumTargets-1:MaxStreams] != '0 &&
                                             cmd_count_q[12:0] != '0));
        assert (dut.one_q.stream_align_bad == stream_align_bad);
      end
      if (check_q[2]) begin
        assert (dut.two_q.count_high == cmd_count_q[63:32]);
        assert (dut.two_q.limit_high == limit[63:32]);
        assert (dut.two_q.low_later == (cmd_count_q[31:0] > limit[31:0]));
        for (int t = 0; t < int'(NumTargets); t++) begin
          assert (dut.two_q.match[t] == (cmd_count_q == at[t]));
        end
        assert (dut.two_q.unlocked == !cmd_locked_q);
        assert (dut.two_q.targets_bad == (cmd_targets_q == '0 || (cmd_targets_q & ~exists) != '0));
        assert (dut.two_q.beam_align_bad == (cmd_targets_q[NumTargets-1:MaxStreams] != '0 &&
                                             cmd_count_q[12:0] != '0));
        assert (dut.two_q.stream_align_bad == stream_align_bad);
      end
      if (check_q[3]) begin
        assert (dut.three_q.later == (wide_t'(cmd_count_q) > limit));
        for (int t = 0; t < int'(NumTargets); t++) begin
          assert (dut.three_q.match[t] == (cmd_count_q == at[t]));
        end
        assert (dut.three_q.unlocked == !cmd_locked_q);
        assert (dut.three_q.targets_bad == (cmd_targets_q == '0 ||
                                            (cmd_targets_q & ~exists) != '0));
        assert (dut.three_q.beam_align_bad == (cmd_targets_q[NumTargets-1:MaxStreams] != '0 &&
                                               cmd_count_q[12:0] != '0));
        assert (dut.three_q.stream_align_bad == stream_align_bad);
      end

      // Keep landings and near landings on armed targets
      assert ((dut.landed_q & ~armed) == '0 && (dut.soon_q & ~armed) == '0);

      // Tie the time base pipeline to the harness delay line, or to its reset
      assert (time_ready_q[2:1] == '0 || time_ready_q[0]);
      assert (!time_ready_q[2] || time_ready_q[1]);
      assert (time_ready_q[1] || check_q[3:1] == '0);
      assert (time_ready_q[2] || (check_q[3:2] == '0 && armed == '0));
      if (time_ready_q[0]) begin
        assert (spread_form(time_delay_q[0]));
        assert ({dut.time_one_q.now_high, dut.time_one_q.now_low} == time_delay_q[0]);
        assert ({dut.time_one_q.soon_carry, dut.time_one_q.soon_low} ==
                33'(time_delay_q[0][31:0]) + 33'(CancelMargin));
        assert ({dut.time_one_q.drain_borrow, dut.time_one_q.drain_low} ==
                33'(time_delay_q[0][31:0]) - 33'(DrainSamples));
      end else begin
        assert (dut.time_one_q == '0);
      end
      if (time_ready_q[1]) begin
        assert (spread_form(time_delay_q[1]));
        assert (dut.time_two_q.now == time_delay_q[1]);
        assert (dut.time_two_q.soon == time_delay_q[1] + count_t'(CancelMargin));
        assert (dut.time_two_q.drain == time_delay_q[1] - count_t'(DrainSamples));
        assert (dut.time_two_q.drain_negative == (time_delay_q[1] < count_t'(DrainSamples)));
      end else begin
        assert (dut.time_two_q == '0);
      end

      // Tie each compare to the time and the count of the cycle before
      assert (dut.valid_cmp_q == armed_last_q);
      for (int t = 0; t < int'(NumTargets); t++) begin
        if (armed_last_q[t] && armed[t]) begin
          assert (at[t] == at_before_q[t]);
        end
        if (time_ready_q[2]) begin
          assert (dut.now_high_gt_q[t] == (time_delay_q[2][63:32] > at_before_q[t][63:32]));
          assert (dut.now_high_eq_q[t] == (time_delay_q[2][63:32] == at_before_q[t][63:32]));
          assert (dut.now_low_ge_q[t] == (time_delay_q[2][31:0] >= at_before_q[t][31:0]));
          assert (dut.drain_high_gt_q[t] == (drain[63:32] > at_before_q[t][63:32]));
          assert (dut.drain_high_eq_q[t] == (drain[63:32] == at_before_q[t][63:32]));
          assert (dut.drain_low_ge_q[t] == (drain[31:0] >= at_before_q[t][31:0]));
        end else begin
          // Compare the reset pipeline's zeros, or hold the reset values
          assert (!dut.now_high_gt_q[t] && !dut.drain_high_gt_q[t]);
          assert (dut.now_high_eq_q[t] == (time_ready_q[0] && at_before_q[t][63:32] == '0));
          assert (dut.now_low_ge_q[t] == (time_ready_q[0] && at_before_q[t][31:0] == '0));
          assert (dut.drain_high_eq_q[t] == dut.now_high_eq_q[t]);
          assert (dut.drain_low_ge_q[t] == dut.now_low_ge_q[t]);
        end
      end
      if (time_ready_q[2]) begin
        assert (spread_form(time_delay_q[2]));
        assert (dut.drain_negative_q == (time_delay_q[2] < count_t'(DrainSamples)));
      end else begin
        assert (!dut.drain_negative_q);
      end
    end
  end

  // Find two pending arms, told apart by their counts
  always_comb begin
    pending = armed & ~draining;
    two_pending = 1'b0;
    for (int t = 0; t < int'(NumTargets); t++) begin
      for (int u = 0; u < int'(NumTargets); u++) begin
        if (pending[t] && pending[u] && at[t] != at[u]) begin
          two_pending = 1'b1;
        end
      end
    end
  end

  // Reach the states that need three commands
  always_comb begin
    if (started_q) begin
      cover (decide && !cmd_cancel_q && two_pending);
      cover (decide && cmd_cancel_q && expected_reason == 4'd0 && two_pending);
      cover (decide && expected_reason == 4'd5 && (match & newest_q & ~draining) != '0 &&
             (pending & ~newest_q) != '0);
      cover (decide && decided_q == 2'd2 && copied_q);
      cover (decide && decided_q == 2'd3 && copied_q && two_pending);
    end
  end

endmodule
