// Fractional resampler

module ebc_resampler #(
    parameter int unsigned Stream = 0
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  ebc_pkg::timebase_t   time_i,
    input  ebc_pkg::cplx8_t      sample_i,
    input  logic                 fill_i,
    input  ebc_pkg::stream_sw_t  sw_i,
    input  ebc_pkg::model_step_t step_i,
    input  ebc_pkg::ecc_inject_t inject_i,
    input  ebc_pkg::tbl_req_t    tbl_req_i,
    output ebc_pkg::tbl_rsp_t    tbl_rsp_o,
    output logic                 init_done_o,
    output logic                 out_valid_o,
    output ebc_pkg::smp16_t      out_o,
    output logic                 clamp_o,
    output logic                 jump_o,
    output ebc_pkg::ecc_event_t  ecc_o,
    output ebc_pkg::ecc_event_t  ecc_coef_o,
    input  logic                 scrub_step_i = 1'b0
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned PtrWidth = 16;
  localparam int unsigned Half = CountWidth / 2;
  localparam int unsigned IntWidth = DelayWidth - DelayFracBits;
  localparam int unsigned DintWidth = 8;
  localparam int unsigned FeedDepth = 8;
  localparam int unsigned LevelWidth = $clog2(FeedDepth + 1);
  localparam int unsigned TapCoefWidth = 16;
  localparam int unsigned RoundShift = 6;
  localparam int unsigned PhaseIndexWidth = $clog2(ResamplerPhases);
  localparam int unsigned NewestOffset = ResamplerTaps / 2 - 1;

  // Outputs ahead of the start at which the tap line is refilled for the start delay
  localparam int unsigned PrefillLead = 30;

  // Samples a refill starts behind the newest tap, so that a few upward slips
  // inside the flagged outputs still leave the line full when they end
  localparam int unsigned RefillLead = 10;

  // A tap-line lag beyond this means the line lost the time base, as after a relock
  localparam int unsigned ResyncLimit = 64;

  typedef logic signed [DintWidth-1:0] dint_t;
  typedef logic [PtrWidth-1:0] ptr_t;

  typedef struct packed {
    logic    fill;
    cplx8_t  sample;
  } tap_t;

  typedef logic [ResamplerTaps-1:0][TapCoefWidth-1:0] coef_word_t;
  typedef cplx8_t [ResamplerTaps-1:0] tap_row_t;

  // Output fields that wait for the multiply-add
  typedef struct packed {
    index_t     index;
    smp_flags_t flags;
    logic       clamp;
    logic       jump;
  } side_t;

  logic                         slot;
  logic                         starting;

  // Count stage
  logic                         cnt_valid_q;
  count_t                       cnt_n_q;
  count_t                       cnt_lead_q;

  // Compare stage
  logic                         cmp_valid_q;
  ptr_t                         cmp_n_q;
  logic                         cmp_step_lo_q;
  logic                         cmp_step_hi_q;
  logic                         cmp_at_hi_gt_q;
  logic                         cmp_at_hi_eq_q;
  logic                         cmp_at_lo_ge_q;
  logic                         cmp_lead_lo_q;
  logic                         cmp_lead_hi_q;
  logic                         cmp_pending_q;
  logic                         cmp_starting_q;
  logic                         cmp_next_enable_q;
  logic                         cmp_cur_enable_q;
  logic signed [DelayWidth-1:0] cmp_delay_q;
  logic signed [ DiffWidth-1:0] cmp_delay_inc_q;
  logic                         cmp_latch;
  logic                         cmp_running;
  logic                         cmp_prefill;

  // Accumulate stage
  logic                         acc_valid_q;
  ptr_t                         acc_n_q;
  logic                         acc_running_q;
  logic                         acc_starting_q;
  logic                         acc_prefill_q;
  logic signed [  IntWidth-1:0] acc_start_int_q;
  logic signed [DelayWidth-1:0] delay_q;
  logic signed [ DiffWidth-1:0] delay_inc_q;

  // Clamp stage
  logic                         clp_valid_q;
  ptr_t                         clp_n_q;
  logic                         clp_running_q;
  logic                         clp_prefill_q;
  logic                         clp_clamped_q;
  dint_t                        clp_dint_q;
  logic                         hold_q;
  dint_t                        hold_dint_q;
  logic                         hold_clamped_q;
  dint_t                        delay_dint;
  logic                         delay_clamped;
  dint_t                        start_dint;
  logic                         start_clamped;

  // Steer stage
  logic                         str_valid_q;
  logic        [IndexWidth-1:0] str_index_q;
  ptr_t                         str_target_q;
  logic                         str_refill_q;
  logic                         str_jump_q;
  logic                         str_running_q;
  logic                         str_clamped_q;
  dint_t                        dint_prev_q;
  logic                         running_prev_q;
  logic signed [   DintWidth:0] dint_step;
  logic                         dint_moved;

  // Tap stage
  tap_t                         taps_q            [ResamplerTaps];
  ptr_t                         head_q;
  logic        [           4:0] pushed_q;
  logic        [           4:0] refill_left_q;
  logic                         synced_q;
  logic                         tap_valid_q;
  logic        [IndexWidth-1:0] tap_index_q;
  logic                         tap_zero_q;
  logic                         tap_clamped_q;
  logic                         tap_clamp_event_q;
  logic                         tap_jump_q;
  ptr_t                         deficit;
  logic                         resync;
  logic                         refill;
  logic        [           1:0] want;
  logic        [           1:0] pop;
  logic        [           5:0] pushed_sum;
  logic        [           4:0] pushed_next;
  logic                         tap_zero;

  // Feed queue
  logic        [LevelWidth-1:0] feed_level;
  cplx8_t      [           1:0] feed_sample;
  logic        [           1:0] feed_fill;
  logic                         flush;
  ptr_t                         flush_next;

  // Coefficients and multiply-add
  logic                         window_init_done;
  logic                         coef_init_done;
  logic                         coef_read;
  coef_word_t                   coef;
  logic                         coef_ded;
  logic                         taps_filled;
  logic                         mac_zero;
  tap_row_t                     tap_samples;
  side_t                        mac_side_in;
  side_t                        mac_side_out;
  logic                         mac_valid;
  cplx16_t                      mac_data;
  logic                         mac_saturated;

  assign slot = time_i.slot && time_i.locked;
  assign starting = sw_i.pending && !sw_i.cur.enable && sw_i.next.enable;

  // Window RAM and feed queue
  ebc_resampler_window #(
      .FeedDepth(FeedDepth)
  ) u_window (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .inject_i     (inject_i),
      .init_done_o  (window_init_done),
      .wr_valid_i   (time_i.slot),
      .wr_locked_i  (time_i.locked),
      .wr_index_i   (time_i.count[PtrWidth-1:0]),
      .wr_sample_i  (sample_i),
      .wr_fill_i    (fill_i),
      .flush_i      (flush),
      .flush_next_i (flush_next),
      .want_i       (want),
      .level_o      (feed_level),
      .head_sample_o(feed_sample),
      .head_fill_o  (feed_fill),
      .ecc_o        (ecc_o)
  );

  // Label the output count and the prefill count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_valid_q <= 1'b0;
      cnt_n_q <= '0;
      cnt_lead_q <= '0;
    end else begin
      cnt_valid_q <= slot;
      if (slot) begin
        cnt_n_q <= time_i.count - count_t'(ResamplerLatency);
        cnt_lead_q <= time_i.count - count_t'(ResamplerLatency) + count_t'(PrefillLead);
      end
    end
  end

  // Compare the count halves with the step record and the switch count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q <= 1'b0;
      cmp_n_q <= '0;
      cmp_step_lo_q <= 1'b0;
      cmp_step_hi_q <= 1'b0;
      cmp_at_hi_gt_q <= 1'b0;
      cmp_at_hi_eq_q <= 1'b0;
      cmp_at_lo_ge_q <= 1'b0;
      cmp_lead_lo_q <= 1'b0;
      cmp_lead_hi_q <= 1'b0;
      cmp_pending_q <= 1'b0;
      cmp_starting_q <= 1'b0;
      cmp_next_enable_q <= 1'b0;
      cmp_cur_enable_q <= 1'b0;
      cmp_delay_q <= '0;
      cmp_delay_inc_q <= '0;
    end else begin
      cmp_valid_q <= cnt_valid_q;
      if (cnt_valid_q) begin
        cmp_n_q <= cnt_n_q[PtrWidth-1:0];
        cmp_step_lo_q <= cnt_n_q[Half-1:0] == step_i.start[Half-1:0];
        cmp_step_hi_q <= cnt_n_q[CountWidth-1:Half] == step_i.start[CountWidth-1:Half];
        cmp_at_hi_gt_q <= cnt_n_q[CountWidth-1:Half] > sw_i.at[CountWidth-1:Half];
        cmp_at_hi_eq_q <= cnt_n_q[CountWidth-1:Half] == sw_i.at[CountWidth-1:Half];
        cmp_at_lo_ge_q <= cnt_n_q[Half-1:0] >= sw_i.at[Half-1:0];
        cmp_lead_lo_q <= cnt_lead_q[Half-1:0] == sw_i.at[Half-1:0];
        cmp_lead_hi_q <= cnt_lead_q[CountWidth-1:Half] == sw_i.at[CountWidth-1:Half];
        cmp_pending_q <= sw_i.pending;
        cmp_starting_q <= starting;
        cmp_next_enable_q <= sw_i.next.enable;
        cmp_cur_enable_q <= sw_i.cur.enable;
        cmp_delay_q <= step_i.delay;
        cmp_delay_inc_q <= step_i.delay_inc;
      end
    end
  end

  assign cmp_latch   = cmp_step_lo_q && cmp_step_hi_q;
  assign cmp_prefill = cmp_starting_q && cmp_lead_lo_q && cmp_lead_hi_q;

  // Pick the enable bank for this output
  always_comb begin
    cmp_running = cmp_cur_enable_q;
    if (cmp_pending_q && (cmp_at_hi_gt_q || (cmp_at_hi_eq_q && cmp_at_lo_ge_q))) begin
      cmp_running = cmp_next_enable_q;
    end
  end

  // Latch the record at its start, else add the increment
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= 1'b0;
      acc_n_q <= '0;
      acc_running_q <= 1'b0;
      acc_starting_q <= 1'b0;
      acc_prefill_q <= 1'b0;
      acc_start_int_q <= '0;
      delay_q <= '0;
      delay_inc_q <= '0;
    end else begin
      acc_valid_q <= cmp_valid_q;
      if (cmp_valid_q) begin
        acc_n_q <= cmp_n_q;
        acc_running_q <= cmp_running;
        acc_starting_q <= cmp_starting_q;
        acc_prefill_q <= cmp_prefill;
        acc_start_int_q <= cmp_delay_q[DelayWidth-1:DelayFracBits];
        if (cmp_latch) begin
          delay_q <= cmp_delay_q;
          delay_inc_q <= cmp_delay_inc_q;
        end else begin
          delay_q <= delay_q + DelayWidth'(delay_inc_q);
        end
      end
    end
  end

  // Clamp an integer delay to the window
  function automatic dint_t clamp_dint(logic signed [IntWidth-1:0] value);
    if (value > IntWidth'(DelayIntMax)) begin
      return dint_t'(DelayIntMax);
    end
    if (value < IntWidth'(DelayIntMin)) begin
      return dint_t'(DelayIntMin);
    end
    return dint_t'(value);
  endfunction

  assign delay_dint = clamp_dint(delay_q[DelayWidth-1:DelayFracBits]);
  assign delay_clamped = IntWidth'(delay_dint) != delay_q[DelayWidth-1:DelayFracBits];
  assign start_dint = clamp_dint(acc_start_int_q);
  assign start_clamped = IntWidth'(start_dint) != acc_start_int_q;

  // Hold the start delay from the prefill until the stream runs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clp_valid_q <= 1'b0;
      clp_n_q <= '0;
      clp_running_q <= 1'b0;
      clp_prefill_q <= 1'b0;
      clp_clamped_q <= 1'b0;
      clp_dint_q <= '0;
      hold_q <= 1'b0;
      hold_dint_q <= '0;
      hold_clamped_q <= 1'b0;
    end else begin
      clp_valid_q <= acc_valid_q;
      if (acc_valid_q) begin
        clp_n_q <= acc_n_q;
        clp_running_q <= acc_running_q;
        clp_prefill_q <= acc_prefill_q;
        if (acc_prefill_q) begin
          hold_q <= 1'b1;
          hold_dint_q <= start_dint;
          hold_clamped_q <= start_clamped;
          clp_dint_q <= start_dint;
          clp_clamped_q <= start_clamped;
        end else if (hold_q && !acc_running_q && acc_starting_q) begin
          clp_dint_q <= hold_dint_q;
          clp_clamped_q <= hold_clamped_q;
        end else begin
          hold_q <= 1'b0;
          clp_dint_q <= delay_dint;
          clp_clamped_q <= delay_clamped;
        end
      end
    end
  end

  // Find slips and jumps, and the newest tap this output needs
  assign dint_step  = (DintWidth + 1)'(clp_dint_q) - (DintWidth + 1)'(dint_prev_q);
  assign dint_moved = (dint_step > (DintWidth + 1)'(1)) || (dint_step < -(DintWidth + 1)'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      str_valid_q <= 1'b0;
      str_index_q <= '0;
      str_target_q <= '0;
      str_refill_q <= 1'b0;
      str_jump_q <= 1'b0;
      str_running_q <= 1'b0;
      str_clamped_q <= 1'b0;
      dint_prev_q <= '0;
      running_prev_q <= 1'b0;
    end else begin
      str_valid_q <= clp_valid_q;
      if (clp_valid_q) begin
        str_index_q <= clp_n_q[IndexWidth-1:0];
        str_target_q <= clp_n_q - PtrWidth'(clp_dint_q) + PtrWidth'(NewestOffset);
        str_refill_q <= dint_moved || clp_prefill_q;
        str_jump_q <= dint_moved && clp_running_q && running_prev_q;
        str_running_q <= clp_running_q;
        str_clamped_q <= clp_clamped_q;
        dint_prev_q <= clp_dint_q;
        running_prev_q <= clp_running_q;
      end
    end
  end

  // Decide the refill or the advance of the tap line
  assign deficit = str_target_q - head_q;
  assign resync = !synced_q || deficit[PtrWidth-1] || (deficit > PtrWidth'(ResyncLimit));
  assign refill = str_valid_q && (str_refill_q || resync);
  assign flush = refill;
  assign flush_next = str_target_q - PtrWidth'(RefillLead) + 1'b1;

  // Ask for up to two samples, and pop what the window's queue also holds
  always_comb begin
    want = 2'd0;
    if (str_valid_q && !refill) begin
      if (deficit >= PtrWidth'(2)) begin
        want = 2'd2;
      end else if (deficit != '0) begin
        want = 2'd1;
      end
    end
  end

  assign pop = feed_pop(want, 32'(feed_level));

  assign pushed_sum = 6'(pushed_q) + 6'(pop);
  assign pushed_next = (pushed_sum >= 6'(ResamplerTaps)) ? 5'(ResamplerTaps) : pushed_sum[4:0];
  assign tap_zero = refill || (refill_left_q != '0) || (pushed_next != 5'(ResamplerTaps)) ||
      (deficit != PtrWidth'(pop));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      pushed_q <= '0;
      refill_left_q <= '0;
      synced_q <= 1'b0;
    end else if (refill) begin
      head_q <= str_target_q - PtrWidth'(RefillLead);
      pushed_q <= '0;
      refill_left_q <= 5'(JumpFlagOutputs - 1);
      synced_q <= 1'b1;
    end else if (str_valid_q) begin
      head_q   <= head_q + PtrWidth'(pop);
      pushed_q <= pushed_next;
      if (refill_left_q != '0) begin
        refill_left_q <= refill_left_q - 1'b1;
      end
    end
  end

  // Shift the tap line by the samples taken from the queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned tap = 0; tap < ResamplerTaps; tap++) begin
        taps_q[tap] <= '0;
      end
    end else if (pop == 2'd1) begin
      for (int unsigned tap = 0; tap < ResamplerTaps - 1; tap++) begin
        taps_q[tap] <= taps_q[tap+1];
      end
      taps_q[ResamplerTaps-1] <= '{fill: feed_fill[0], sample : feed_sample[0]};
    end else if (pop == 2'd2) begin
      for (int unsigned tap = 0; tap < ResamplerTaps - 2; tap++) begin
        taps_q[tap] <= taps_q[tap+2];
      end
      taps_q[ResamplerTaps-2] <= '{fill: feed_fill[0], sample : feed_sample[0]};
      taps_q[ResamplerTaps-1] <= '{fill: feed_fill[1], sample : feed_sample[1]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_valid_q <= 1'b0;
      tap_index_q <= '0;
      tap_zero_q <= 1'b0;
      tap_clamped_q <= 1'b0;
      tap_clamp_event_q <= 1'b0;
      tap_jump_q <= 1'b0;
    end else begin
      tap_valid_q <= str_valid_q;
      if (str_valid_q) begin
        tap_index_q <= str_index_q;
        tap_zero_q <= tap_zero;
        tap_clamped_q <= str_clamped_q;
        tap_clamp_event_q <= str_clamped_q && str_running_q;
        tap_jump_q <= str_jump_q;
      end
    end
  end

  // Ask for the phase of every running output a cycle ahead, because the table
  // registers the request before it reads
  assign coef_read = acc_valid_q && acc_running_q;

  ebc_resampler_coef #(
      .Stream   (Stream),
      .CoefWidth(TapCoefWidth)
  ) u_coef (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .inject_i    (inject_i),
      .init_done_o (coef_init_done),
      .rd_valid_i  (coef_read),
      .rd_phase_i  (delay_q[DelayFracBits-1-:PhaseIndexWidth]),
      .coef_o      (coef),
      .coef_ded_o  (coef_ded),
      .tbl_req_i   (tbl_req_i),
      .tbl_rsp_o   (tbl_rsp_o),
      .ecc_o       (ecc_coef_o),
      .scrub_step_i(scrub_step_i)
  );

  // Register the joined flag, because both halves come from other partitions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_o <= 1'b0;
    end else begin
      init_done_o <= window_init_done && coef_init_done;
    end
  end

  // Collect the fill flags of all taps
  always_comb begin
    taps_filled = 1'b0;
    for (int unsigned tap = 0; tap < ResamplerTaps; tap++) begin
      taps_filled = taps_filled || taps_q[tap].fill;
      tap_samples[tap] = taps_q[tap].sample;
    end
  end

  // Zero a refilled output. A coefficient word lost to a double-bit error
  // arrives as zeros, so its output is zero too.
  assign mac_zero = tap_zero_q;
  assign mac_side_in = '{
          index: tap_index_q,
          flags: '{
              delay: tap_zero_q || tap_clamped_q,
              fill: !tap_zero_q && (taps_filled || coef_ded)
          },
          clamp: tap_clamp_event_q,
          jump: tap_jump_q
      };

  // Round in the last adder stage, because the tree registers its operands
  // and the unit keeps its latency
  ebc_mac_tree #(
      .Taps            (ResamplerTaps),
      .sample_t        (cplx8_t),
      .CoefWidth       (TapCoefWidth),
      .result_t        (cplx16_t),
      .Shift           (RoundShift),
      .SideWidth       ($bits(side_t)),
      .RoundWithLastAdd(1'b1)
  ) u_mac (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (tap_valid_q),
      .zero_i     (mac_zero),
      .sample_i   (tap_samples),
      .coef_i     (coef),
      .side_i     (mac_side_in),
      .valid_o    (mac_valid),
      .data_o     (mac_data),
      .saturated_o(mac_saturated),
      .side_o     (mac_side_out)
  );

  assign out_valid_o = mac_valid;
  assign out_o = '{index: mac_side_out.index, flags: mac_side_out.flags, data: mac_data};
  assign clamp_o = mac_valid && mac_side_out.clamp;
  assign jump_o = mac_valid && mac_side_out.jump;

  // Fields and flags this unit does not use
  logic unused_inputs;
  assign unused_inputs = ^{sw_i.cur[$bits(
      stream_cfg_t
  )-2:0], sw_i.next[$bits(
      stream_cfg_t
  )-2:0], step_i.phase, step_i.phase_inc, mac_saturated};

  `EBC_ASSERT_INIT(stream_in_range_a, Stream < MaxStreams)
  `EBC_ASSERT_INIT(window_reach_a, ResamplerLatency >= ResamplerTaps / 2 - DelayIntMin)
  `EBC_ASSERT_NEVER(slot_before_init_a, slot && !init_done_o, clk_i, rst_ni)
  `EBC_ASSERT(start_record_a,
              (cnt_valid_q && starting && cnt_lead_q == sw_i.at) |-> (step_i.start == sw_i.at),
              clk_i, rst_ni)
  `EBC_ASSERT(step_record_a,
              (cmp_valid_q && cmp_running && cmp_n_q[ModelStepLog2-1:0] == '0) |-> cmp_latch,
              clk_i, rst_ni)
  `EBC_ASSERT_NEVER(resync_running_a,
                    refill && !str_refill_q && resync && synced_q && str_running_q, clk_i, rst_ni)
  `EBC_ASSERT(clamp_with_output_a, clamp_o |-> out_valid_o, clk_i, rst_ni)
  `EBC_ASSERT(jump_with_output_a, jump_o |-> out_valid_o, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(out_valid_known_a, out_valid_o, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(out_flags_known_a, out_o.flags, clk_i, rst_ni)
  `EBC_COVER(jump_cover_c, jump_o, clk_i, rst_ni)
  `EBC_COVER(clamp_cover_c, clamp_o, clk_i, rst_ni)
  `EBC_COVER(double_advance_c, pop == 2'd2 && refill_left_q == '0, clk_i, rst_ni)
  `EBC_COVER(coef_ded_c, tap_valid_q && coef_ded, clk_i, rst_ni)
  `EBC_COVER(late_line_c, tap_valid_q && tap_zero_q && refill_left_q == '0 && !refill, clk_i,
             rst_ni)

endmodule
