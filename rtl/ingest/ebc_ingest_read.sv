// Ingest read side and time base

module ebc_ingest_read #(
    parameter int unsigned NumStreams = 4,
    parameter int unsigned DataWidth  = 64,
    parameter int unsigned PtrWidth   = 7
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    rd_rst_ni,
    input  logic                                    ram_ready_i,
    input  ebc_pkg::ingest_cfg_t                    cfg_i,
    input  logic                                    data_valid_i,
    output logic                                    data_ready_o,
    input  logic                    [DataWidth-1:0] data_i,
    input  logic                    [ PtrWidth-1:0] data_level_i,
    input  logic                                    entry_valid_i,
    output logic                                    entry_ready_o,
    input  logic                    [ PtrWidth-1:0] entry_tag_i,
    input  ebc_pkg::count_t                         entry_count_i,
    input  logic                                    entry_start_i,
    input  logic                                    overflow_toggle_i,
    input  logic                                    drop_toggle_i,
    output ebc_pkg::timebase_t                      time_o,
    output ebc_pkg::ingest_slot_t                   slot_o,
    output ebc_pkg::ingest_status_t                 status_o
);

  `include "ebc_assert.svh"

  localparam int unsigned Depth = 1 << (PtrWidth - 1);
  localparam int unsigned CountWidth = ebc_pkg::CountWidth;

  // Low count bits kept with a beat, and the range in which they are exact
  localparam int unsigned LeadWidth = 13;
  localparam int unsigned NearBit = 11;
  localparam int unsigned SplitBit = 37;

  localparam int unsigned SkidDepth = 8;
  localparam int unsigned SkidLevelWidth = $clog2(SkidDepth + 1);
  localparam int unsigned CreditWidth = SkidLevelWidth + 1;
  localparam int unsigned RunWidth = 17;
  localparam int unsigned LastPhase = ebc_pkg::SlotCycles - 1;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [LeadWidth-1:0] low;
    logic                 in_range;
    logic                 sign;
    logic                 live;
  } head_t;

  typedef logic [RunWidth-1:0] run_t;

  // Stage A, popped beat
  logic                                              a_valid_q;
  logic                                              a_hit_q;
  logic                                              a_start_q;
  logic                                              a_live_q;
  logic                    [          DataWidth-1:0] a_data_q;
  ebc_pkg::count_t                                   a_count_q;
  logic                    [           PtrWidth-1:0] read_pos_q;
  logic                    [           PtrWidth-1:0] flush_q;

  // Stage B, beat count
  logic                                              b_valid_q;
  logic                                              b_start_q;
  logic                                              b_live_q;
  logic                    [          DataWidth-1:0] b_data_q;
  ebc_pkg::count_t                                   b_count_q;
  ebc_pkg::count_t                                   seq_count_q;
  logic                                              seq_known_q;

  // Stage C, distance to the time base
  logic                                              c_valid_q;
  logic                                              c_live_q;
  logic                    [          DataWidth-1:0] c_data_q;
  logic                    [          LeadWidth-1:0] c_low_q;
  ebc_pkg::count_t                                   c_diff_q;

  // Stage D, range of the distance
  logic                                              d_valid_q;
  logic                                              d_live_q;
  logic                                              d_sign_q;
  logic                                              d_high_ones_q;
  logic                                              d_high_zeros_q;
  logic                                              d_low_ones_q;
  logic                                              d_low_zeros_q;
  logic                    [          DataWidth-1:0] d_data_q;
  logic                    [          LeadWidth-1:0] d_low_q;

  // Skid buffer and head
  head_t                                             skid_in;
  head_t                                             skid_out;
  logic                                              skid_ready;
  logic                                              skid_valid;
  logic                                              skid_pop;
  logic                    [     SkidLevelWidth-1:0] skid_level;
  logic                                              head_valid_q;
  head_t                                             head_q;

  // Time base
  logic                    [                    2:0] phase_q;
  ebc_pkg::count_t                                   time_q;
  logic                                              locked_q;
  run_t                                              stale_run_q;
  run_t                                              window_run_q;
  run_t                                              fill_run_q;
  logic                                              overflow_seen_sync;
  logic                                              drop_seen_sync;
  logic                                              overflow_seen_q;
  logic                                              drop_seen_q;
  ebc_pkg::timebase_t                                time_out_q;
  ebc_pkg::ingest_slot_t                             slot_out_q;
  ebc_pkg::ingest_status_t                           status_q;

  logic                                              relock;
  logic                                              slot_now;
  logic                    [        CreditWidth-1:0] credits_used;
  logic                                              pop;
  logic                                              tag_hit;
  ebc_pkg::count_t                                   a_count_sel;
  logic                                              lock_now;
  ebc_pkg::count_t                                   b_diff;
  ebc_pkg::count_t                                   lock_time;
  logic                    [          LeadWidth-1:0] lead;
  logic                                              head_dead;
  logic                                              head_stale;
  logic                                              head_early;
  logic                                              head_due;
  logic                                              take;
  logic                                              stale_drop;
  logic                                              window_drop;
  logic                                              head_leaves;
  logic                                              fill_event;
  logic                                              overflow_event;
  logic                                              drop_event;
  logic                                              window_event;
  logic                                              lol_event;
  ebc_pkg::cplx8_t         [ebc_pkg::MaxStreams-1:0] take_data;
  run_t                                              lol_limit;

  assign relock = cfg_i.relock;
  assign slot_now = !phase_q[0];

  // Pop only when the skid buffer has a place for every beat in flight
  assign credits_used = CreditWidth'(skid_level) + CreditWidth'(a_valid_q) +
      CreditWidth'(b_valid_q) + CreditWidth'(c_valid_q) + CreditWidth'(d_valid_q);
  assign pop = data_valid_i && (credits_used < CreditWidth'(SkidDepth));
  assign tag_hit = entry_valid_i && (entry_tag_i == read_pos_q);
  assign data_ready_o = pop;
  assign entry_ready_o = pop && tag_hit;

  // Pop stage
  always_ff @(posedge clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      a_valid_q <= 1'b0;
      a_hit_q <= 1'b0;
      a_start_q <= 1'b0;
      a_live_q <= 1'b0;
      read_pos_q <= '0;
      flush_q <= '0;
    end else begin
      a_valid_q <= pop;
      if (pop) begin
        a_hit_q   <= tag_hit;
        a_start_q <= tag_hit && entry_start_i;
      end
      a_live_q   <= pop && (flush_q == '0) && !relock;
      read_pos_q <= read_pos_q + PtrWidth'(pop);

      // Flush what is visible at a relock
      if (relock) begin
        flush_q <= data_level_i - PtrWidth'(pop);
      end else if (pop && (flush_q != '0)) begin
        flush_q <= flush_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      a_data_q  <= data_i;
      a_count_q <= entry_count_i;
    end
  end

  // Count stage
  assign a_count_sel = a_hit_q ? a_count_q : seq_count_q;

  always_ff @(posedge clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      b_valid_q <= 1'b0;
      b_start_q <= 1'b0;
      b_live_q <= 1'b0;
      seq_count_q <= '0;
      seq_known_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid_q;
      b_start_q <= a_valid_q && a_start_q;
      b_live_q  <= a_valid_q && a_live_q && !relock;
      if (a_valid_q) begin
        seq_count_q <= a_count_sel + 1'b1;
        seq_known_q <= seq_known_q || a_hit_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q) begin
      b_data_q  <= a_data_q;
      b_count_q <= a_count_sel;
    end
  end

  // Lock on an eligible packet start, and take the distance to T
  assign lock_now = b_valid_q && b_live_q && b_start_q && !locked_q && ram_ready_i && !relock;
  assign b_diff = b_count_q - time_q;
  assign lock_time = b_count_q - CountWidth'(cfg_i.playout);

  always_ff @(posedge clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      c_valid_q <= 1'b0;
      c_live_q  <= 1'b0;
    end else begin
      c_valid_q <= b_valid_q;
      c_live_q  <= b_valid_q && b_live_q && (locked_q || lock_now) && !relock;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_q) begin
      c_data_q <= b_data_q;
      c_low_q  <= b_count_q[LeadWidth-1:0];
      c_diff_q <= lock_now ? CountWidth'(cfg_i.playout) : b_diff;
    end
  end

  // Reduce the upper distance bits in two halves
  always_ff @(posedge clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      d_valid_q <= 1'b0;
      d_live_q  <= 1'b0;
    end else begin
      d_valid_q <= c_valid_q;
      d_live_q  <= c_valid_q && c_live_q && !relock;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_valid_q) begin
      d_data_q <= c_data_q;
      d_low_q <= c_low_q;
      d_sign_q <= c_diff_q[CountWidth-1];
      d_high_ones_q <= &c_diff_q[CountWidth-1:SplitBit];
      d_high_zeros_q <= ~|c_diff_q[CountWidth-1:SplitBit];
      d_low_ones_q <= &c_diff_q[SplitBit-1:NearBit];
      d_low_zeros_q <= ~|c_diff_q[SplitBit-1:NearBit];
    end
  end

  // Queue classified beats for the head
  assign skid_in.data = d_data_q;
  assign skid_in.low = d_low_q;
  assign skid_in.in_range = (d_high_ones_q && d_low_ones_q) || (d_high_zeros_q && d_low_zeros_q);
  assign skid_in.sign = d_sign_q;
  assign skid_in.live = d_live_q;

  ebc_fifo_sync #(
      .Width($bits(head_t)),
      .Depth(SkidDepth)
  ) u_skid (
      .clk_i     (clk_i),
      .rst_ni    (rd_rst_ni),
      .clear_i   (relock),
      .wr_valid_i(d_valid_q),
      .wr_ready_o(skid_ready),
      .wr_data_i (skid_in),
      .rd_valid_o(skid_valid),
      .rd_ready_i(skid_pop),
      .rd_data_o (skid_out),
      .level_o   (skid_level)
  );

  // Compare the head with T in the low bits
  assign lead = head_q.low - time_q[LeadWidth-1:0];
  assign head_dead = !head_q.live || !locked_q;
  assign head_stale = head_q.in_range ? lead[LeadWidth-1] : head_q.sign;
  assign head_early = head_q.in_range ?
      (!lead[LeadWidth-1] && (lead > LeadWidth'(ebc_pkg::LockWindow))) : !head_q.sign;
  assign head_due = head_q.in_range && (lead == '0);

  // A write-side drop takes the out-of-window pulse first, so an early head waits a cycle
  assign take = head_valid_q && !head_dead && head_due && slot_now;
  assign stale_drop = head_valid_q && !head_dead && head_stale;
  assign window_drop = head_valid_q && !head_dead && head_early && !drop_event;
  assign head_leaves = head_valid_q && (head_dead || take || stale_drop || window_drop);
  assign skid_pop = skid_valid && (!head_valid_q || head_leaves) && !relock;

  always_ff @(posedge clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (relock) begin
      head_valid_q <= 1'b0;
    end else begin
      head_valid_q <= skid_pop || (head_valid_q && !head_leaves);
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_pop) begin
      head_q <= skid_out;
    end
  end

  // Events from the write side
  ebc_sync_bit #(
      .Width(1)
  ) u_sync_overflow (
      .clk_i (clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (overflow_toggle_i),
      .q_o   (overflow_seen_sync)
  );

  ebc_sync_bit #(
      .Width(1)
  ) u_sync_drop (
      .clk_i (clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (drop_toggle_i),
      .q_o   (drop_seen_sync)
  );

  always_ff @(posedge clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      overflow_seen_q <= 1'b0;
      drop_seen_q <= 1'b0;
    end else begin
      overflow_seen_q <= overflow_seen_sync;
      drop_seen_q <= drop_seen_sync;
    end
  end

  assign overflow_event = overflow_seen_sync ^ overflow_seen_q;
  assign drop_event = drop_seen_sync ^ drop_seen_q;
  assign window_event = window_drop || drop_event;

  // Slot phase and time base
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q  <= '0;
      time_q   <= '0;
      locked_q <= 1'b0;
    end else begin
      phase_q <= (phase_q == 3'(LastPhase)) ? '0 : phase_q + 1'b1;
      if (relock) begin
        locked_q <= 1'b0;
      end else if (lock_now) begin
        locked_q <= 1'b1;
        time_q   <= lock_time;
      end else if (locked_q && slot_now) begin
        time_q <= time_q + 1'b1;
      end
    end
  end

  // Count runs of drops and fills
  assign fill_event = locked_q && slot_now && !take;
  assign lol_limit = RunWidth'(cfg_i.lol_limit);
  assign lol_event = locked_q && !take && !relock &&
      ((stale_drop && (stale_run_q == lol_limit)) ||
       (window_event && (window_run_q == lol_limit)) ||
       (fill_event && (fill_run_q == lol_limit)));

  function automatic run_t run_step(run_t run, logic event_now);
    return (event_now && (run != '1)) ? run + 1'b1 : run;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_run_q  <= '0;
      window_run_q <= '0;
      fill_run_q   <= '0;
    end else if (relock || take || !locked_q) begin
      stale_run_q  <= '0;
      window_run_q <= '0;
      fill_run_q   <= '0;
    end else begin
      stale_run_q  <= run_step(stale_run_q, stale_drop);
      window_run_q <= run_step(window_run_q, window_event);
      fill_run_q   <= run_step(fill_run_q, fill_event);
    end
  end

  // Pass the built streams of a taken beat
  always_comb begin
    take_data = '0;
    if (take) begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        take_data[stream] = ebc_pkg::cplx8_t'(head_q.data[16*stream+:16]);
      end
    end
  end

  // Register the outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_out_q <= '0;
      slot_out_q <= '0;
      status_q   <= '0;
    end else begin
      time_out_q.locked <= locked_q;
      time_out_q.slot <= slot_now;
      time_out_q.count <= time_q;
      slot_out_q.fill <= !take;
      slot_out_q.samples <= take_data;
      status_q.locked <= locked_q;
      status_q.loss_of_lock <= lol_event;
      status_q.filled <= fill_event;
      status_q.stale <= stale_drop;
      status_q.out_of_window <= window_event;
      status_q.overflow <= overflow_event;
    end
  end

  assign time_o   = time_out_q;
  assign slot_o   = slot_out_q;
  assign status_o = status_q;

  `EBC_ASSERT(phase_bound_a, phase_q <= 3'(LastPhase), clk_i, rst_ni)
  `EBC_ASSERT(phase_step_a, (phase_q != 3'(LastPhase)) |=> (phase_q == $past(phase_q) + 1'b1),
              clk_i, rst_ni)
  `EBC_ASSERT(phase_wrap_a, (phase_q == 3'(LastPhase)) |=> (phase_q == '0), clk_i, rst_ni)
  `EBC_ASSERT(time_step_a, (locked_q && !relock) |=> (time_q == $past(time_q) + CountWidth'($past
                           (slot_now))), clk_i, rst_ni)
  `EBC_ASSERT(lock_after_ram_a, !lock_now || ram_ready_i, clk_i, rst_ni)
  `EBC_ASSERT(playout_limit_a, !lock_now || (cfg_i.playout <= 6'(ebc_pkg::PlayoutMax)), clk_i,
              rst_ni)
  `EBC_ASSERT(entry_ahead_a, !entry_valid_i || ((entry_tag_i - read_pos_q) < PtrWidth'(Depth)),
              clk_i, rd_rst_ni)
  `EBC_ASSERT(first_beat_tagged_a, !a_valid_q || a_hit_q || seq_known_q, clk_i, rd_rst_ni)
  `EBC_ASSERT(skid_room_a, !d_valid_q || skid_ready || relock, clk_i, rd_rst_ni)
  `EBC_ASSERT(take_one_event_a, !(take && (stale_drop || window_drop)), clk_i, rd_rst_ni)
  `EBC_ASSERT_KNOWN(time_known_a, time_o, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(status_known_a, status_o, clk_i, rst_ni)

  // Slot counts of the formal harness, checked in simulation. The full count
  // of each beat is carried beside the low bits that the logic keeps.
`ifndef SYNTHESIS
  ebc_pkg::count_t c_count_shadow_q;
  ebc_pkg::count_t d_count_shadow_q;
  ebc_pkg::count_t skid_shadow_q       [$];
  ebc_pkg::count_t head_count_shadow_q;
  ebc_pkg::count_t slot_count_shadow_q;
  logic            slot_seen_shadow_q;

  // Follow each beat's count to the head
  always @(posedge clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      skid_shadow_q.delete();
    end else begin
      if (b_valid_q) begin
        c_count_shadow_q <= b_count_q;
      end
      if (c_valid_q) begin
        d_count_shadow_q <= c_count_shadow_q;
      end
      if (relock) begin
        skid_shadow_q.delete();
      end else begin
        if (skid_pop && skid_shadow_q.size() != 0) begin
          head_count_shadow_q <= skid_shadow_q.pop_front();
        end
        if (d_valid_q && skid_ready) begin
          skid_shadow_q.push_back(d_count_shadow_q);
        end
      end
    end
  end

  // Keep the count of the last locked slot
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_seen_shadow_q <= 1'b0;
    end else if (time_o.slot && time_o.locked) begin
      slot_count_shadow_q <= time_o.count;
      slot_seen_shadow_q  <= 1'b1;
    end else if (!time_o.locked) begin
      slot_seen_shadow_q <= 1'b0;
    end
  end
`endif

  `EBC_ASSERT(take_own_slot_a, !take || head_count_shadow_q == time_q, clk_i, rd_rst_ni)
  `EBC_ASSERT(
      slot_count_step_a,
      !(time_o.slot && time_o.locked && slot_seen_shadow_q) || time_o.count == slot_count_shadow_q + 1'b1,
      clk_i, rst_ni)

endmodule
