// Ring direction engine, flows and decisions

module ebc_ring_engine #(
    parameter int unsigned        NumStreams = 4,
    parameter int unsigned        MaxLog2N   = 13,
    parameter int unsigned        SkewRows   = 1024,
    parameter ebc_pkg::ring_dir_e Dir        = ebc_pkg::DirEast,
    parameter int unsigned        JobDepth   = 8
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  ebc_pkg::timebase_t                                     time_i,
    input  logic                                                   relock_i,
    input  ebc_pkg::stream_sw_t       [            NumStreams-1:0] stream_sw_i,
    input  ebc_pkg::beam_sw_t         [     ebc_pkg::NumBeams-1:0] beam_sw_i,
    input  ebc_pkg::ring_cfg_t                                     cfg_i,
    input  logic                                                   arrive_i,
    input  ebc_pkg::ring_hdr_t                                     arrive_fields_i,
    input  logic                                                   head_valid_i,
    input  ebc_pkg::ring_hdr_t                                     head_i,
    input  ebc_pkg::count_t                                        head_arrival_i,
    input  logic                                                   head_locked_i,
    input  ebc_ring_pkg::slot_t                                    head_slot_i,
    input  ebc_ring_pkg::unit_t                                    head_unit_next_i,
    input  ebc_ring_pkg::entry_t                                   head_entry_i,
    input  ebc_ring_pkg::entry_t                                   oldest_entry_i,
    output ebc_ring_pkg::pick_state_t                              pick_state_o,
    output logic                                                   rewind_o,
    output logic                                                   pop_o,
    output logic                                                   release_o,
    output ebc_ring_pkg::slot_t                                    release_slot_o,
    output ebc_pkg::skew_stat_req_t                                stat_req_o,
    output logic                                                   stat_valid_o,
    input  ebc_pkg::skew_stat_rsp_t                                stat_rsp_i,
    input  logic                      [    $clog2(JobDepth+1)-1:0] job_space_i,
    output logic                                                   job_valid_o,
    output ebc_ring_pkg::ring_job_t                                job_o,
    output logic                      [ebc_pkg::NumDropCauses-1:0] drop_o,
    output logic                                                   generated_o,
    output logic                                                   skip_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;
  import ebc_ring_pkg::*;

  localparam int unsigned SlotWidth = $bits(slot_t);
  localparam int unsigned StreamIdWidth = $bits(stream_id_t);
  localparam int unsigned UnitShift = $clog2(ChunkSamples);
  localparam int unsigned UnitWidth = $bits(unit_t);

  localparam int unsigned StreamWidth = NumStreams > 1 ? $clog2(NumStreams) : 1;
  localparam int unsigned Stages = PickStages;
  localparam int unsigned ReadyMargin = 2 * (1 << MaxLog2N) + RingReadyMargin;
  localparam int unsigned ReadyUnits = ReadyMargin / ChunkSamples;
  localparam int unsigned LowUnitBits = 28;
  localparam int unsigned HighUnitBits = UnitWidth - LowUnitBits;
  localparam int unsigned Half = CountWidth / 2;
  localparam int unsigned WaitWidth = $clog2(RxHeaderEntries + 1);

  typedef logic [StreamWidth-1:0] stream_index_t;
  typedef logic [CountWidth-ArrivalBits-1:0] count_high_t;

  // Candidate carried through the checks
  typedef struct packed {
    logic                 rx;
    logic                 hold;
    logic                 bad;
    logic                 keep;
    logic                 locked;
    beam_id_t             beam;
    stream_index_t        stream;
    logic [SlotWidth-1:0] slot;
    entry_t               entry;
    ring_hdr_t            fields;
    unit_t                next;
    unit_t                unit;
    unit_t                unit_next;
  } cand_t;

  // Flow table and lock
  unit_t                            next_q            [NumBeams][NumStreams];
  logic                             tracking_q;
  logic                             arm_q;
  logic          [             2:0] init_q;
  logic          [   LowUnitBits:0] init_low_q;
  logic          [HighUnitBits-1:0] init_high_q;
  logic                             init_negative_q;
  logic                             init_start;
  logic                             pipe_empty;

  // Candidate pipeline
  logic          [        Stages:1] valid_q;
  cand_t                            s1_q;
  cand_t                            s2_q;
  cand_t                            s3_q;
  cand_t                            s4_q;
  cand_t                            s5_q;
  cand_t         [        Stages:1] held;
  count_t                           time_q;
  unit_t                            s5_inc_q;
  unit_cfg_t                        s5_cfg_q;
  logic                             s5_ready_p_q;
  logic                             s5_late_q;
  logic                             s5_same_q;
  logic                             s5_time_late_q;
  logic                             s5_due_q;
  logic                             s5_match_q;
  logic                             s5_table_same_q;
  logic                             s5_after_same_q;
  logic                             s5_behind_q;
  logic                             s5_hop_limit_q;
  logic                             commit_q;
  logic                             s5_stale;

  // Insertion
  logic          [   WaitWidth-1:0] waiting_q         [NumBeams][NumStreams];
  arrival_t                         hold_arrival_q    [NumBeams][NumStreams];
  logic                             arrive_bad;
  beam_id_t                         arrive_beam;
  stream_index_t                    arrive_stream;
  logic                             arrive_first;
  arrival_t                         scan_arrival;
  count_t                           count_q;
  count_high_t                      count_high_less_q;
  count_t                           hold_time;
  count_t                           unit_time_q;
  logic                             s5_hold_due_q;
  logic                             caught_q;
  logic                             catching_q;
  beam_id_t                         scan_beam_q;
  stream_index_t                    scan_stream_q;
  pick_flow_t                       head_flow;
  logic                             head_bad;
  beam_id_t                         head_beam;
  stream_index_t                    head_stream;
  logic          [      Stages-1:0] head_first;
  logic                             head_follows;
  unit_t                            head_next;
  logic                             scan_busy;
  logic                             squash;
  logic                             scan_want;
  logic                             scan_turn_q;
  pick_state_t                      pick_state;
  logic                             pick_rx;
  logic                             pick_scan;
  logic                             scan_step;
  cand_t                            pick;

  // Unit checks
  logic                             cmp_valid;

  // Decision
  logic                             unused_fields;
  logic                             commit;
  logic                             replay;
  logic                             due_pass;
  logic                             catch_pass;
  logic                             catch_generate;
  ring_hdr_t                        local_fields;

  // Track the lock and restart the flows
  assign pipe_empty = valid_q == '0;
  assign init_start = arm_q && time_i.locked && !relock_i && pipe_empty && init_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      arm_q <= 1'b1;
      init_q <= '0;
      init_low_q <= '0;
      init_high_q <= '0;
      init_negative_q <= 1'b0;
    end else begin
      init_q <= {init_q[1:0], init_start};
      if (!time_i.locked || relock_i) begin
        tracking_q <= 1'b0;
        arm_q <= 1'b1;
        init_q <= '0;
      end else if (init_start) begin
        arm_q <= 1'b0;
      end else if (init_q[2]) begin
        tracking_q <= 1'b1;
      end
      if (init_start) begin
        init_low_q <= {1'b0, time_i.count[UnitShift+:LowUnitBits]} - (LowUnitBits + 1)'(ReadyUnits - 1);
        init_high_q <= time_i.count[CountWidth-1-:HighUnitBits];
      end
      if (init_q[0]) begin
        {init_negative_q, init_high_q} <= {1'b0, init_high_q} - (HighUnitBits + 1)'(init_low_q[LowUnitBits]);
      end
    end
  end

  // Write the flow table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int beam = 0; beam < NumBeams; beam++) begin
        for (int stream = 0; stream < NumStreams; stream++) begin
          next_q[beam][stream] <= '0;
        end
      end
    end else if (init_q[1]) begin
      for (int beam = 0; beam < NumBeams; beam++) begin
        for (int stream = 0; stream < NumStreams; stream++) begin
          next_q[beam][stream] <= init_negative_q ? '0 : {init_high_q, init_low_q[LowUnitBits-1:0]};
        end
      end
    end else if (commit) begin
      next_q[s5_q.beam][s5_q.stream] <= s5_inc_q;
    end
  end

  // Find the flows in flight. A flow in the pipeline is only picked again for
  // a received packet behind a received packet, with next taken as the one
  // that the packet ahead will leave if it is accepted in sequence, or as it
  // is when the packet ahead is at the hop limit. Stage 5 replays the packet
  // when that guess was wrong.
  assign head_flow = pick_flow(
      head_i.kind, head_i.beam, head_i.stream, head_i.timestamp[UnitShift-1:0], NumStreams
  );
  assign head_bad = head_flow.bad;
  assign head_beam = head_flow.beam;
  assign head_stream = stream_index_t'(head_flow.stream);

  // Count the packets of each flow in the receive queue. A packet is counted
  // from the cycle after its arrival count until it is popped.
  assign arrive_bad = fields_bad(
      arrive_fields_i.kind,
      arrive_fields_i.beam,
      arrive_fields_i.stream,
      arrive_fields_i.timestamp[UnitShift-1:0],
      NumStreams
  );
  assign arrive_beam = beam_id_t'(arrive_fields_i.beam);
  assign arrive_stream = stream_index_t'(arrive_fields_i.stream);
  assign arrive_first = arrive_i && !arrive_bad &&
      (waiting_q[arrive_beam][arrive_stream] == '0 ||
       (waiting_q[arrive_beam][arrive_stream] == WaitWidth'(1) && pop_o && !s5_q.bad &&
        s5_q.beam == arrive_beam && s5_q.stream == arrive_stream));

  // Keep the arrival count of the packet that found none of its flow
  // waiting. The packets behind it arrived later, so the scan may hold a flow
  // for longer than it must, never for less.
  always_ff @(posedge clk_i) begin
    if (arrive_first) begin
      hold_arrival_q[arrive_beam][arrive_stream] <= time_i.count[ArrivalBits-1:0];
    end
  end

  // Keep T and its upper bits less one, to restore the held arrival count
  // from its low bits as the receive queue restores its entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      count_high_less_q <= '0;
    end else begin
      count_q <= time_i.count;
      count_high_less_q <= time_i.count[CountWidth-1:ArrivalBits] - 1'b1;
    end
  end

  assign scan_arrival = hold_arrival_q[scan_beam_q][scan_stream_q];
  assign hold_time = {
    scan_arrival > count_q[ArrivalBits-1:0] ? count_high_less_q : count_q[CountWidth-1:ArrivalBits],
    scan_arrival
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int beam = 0; beam < NumBeams; beam++) begin
        for (int stream = 0; stream < NumStreams; stream++) begin
          waiting_q[beam][stream] <= '0;
        end
      end
    end else begin
      for (int beam = 0; beam < NumBeams; beam++) begin
        for (int stream = 0; stream < NumStreams; stream++) begin
          waiting_q[beam][stream] <= waiting_q[beam][stream] +
              WaitWidth'(arrive_i && !arrive_bad && 32'(arrive_beam) == beam &&
                         32'(arrive_stream) == stream) -
              WaitWidth'(pop_o && !s5_q.bad && 32'(s5_q.beam) == beam &&
                         32'(s5_q.stream) == stream);
        end
      end
    end
  end

  assign held = {s5_q, s4_q, s3_q, s2_q, s1_q};

  // Hand the flops that the pick reads to the receive queue
  always_comb begin
    pick_state = '0;
    pick_state.stages.valid = valid_q;
    for (int stage = 1; stage <= Stages; stage++) begin
      pick_state.stages.rx[stage-1] = held[stage].rx;
      pick_state.stages.flow[stage-1] = '{
          bad: held[stage].bad,
          beam: held[stage].beam,
          stream: stream_id_t'(held[stage].stream)
      };
    end
    pick_state.restart   = '{arm: arm_q, init: init_q, tracking: tracking_q};
    pick_state.scan_turn = scan_turn_q;
  end

  assign pick_state_o = pick_state;

  // Take next from the youngest candidate of the head's flow
  assign head_first   = pick_first(head_flow, pick_state.stages);

  always_comb begin
    head_follows = 1'b0;
    head_next = '0;
    scan_busy = 1'b0;
    for (int stage = 1; stage <= Stages; stage++) begin
      if (valid_q[stage]) begin
        scan_busy = scan_busy || (!(held[stage].rx && held[stage].bad) &&
                                  held[stage].beam == scan_beam_q &&
                                  held[stage].stream == scan_stream_q);
      end
      if (head_first[stage-1]) begin
        head_follows = held[stage].rx;
        head_next = held[stage].keep ? held[stage].next : held[stage].unit_next;
      end
    end
  end

  // Decide the pick as the receive queue decides it, so that the scan
  // reaches a due unit within one round whatever the links bring
  assign scan_want = pick_scan_want(pick_state.restart, valid_q, pick_space_t'(job_space_i));
  assign pick_rx = ring_pick(
      head_valid_i, head_flow, pick_state, pick_space_t'(job_space_i), time_i.locked, squash
  );
  assign scan_step = scan_want && !pick_rx;
  assign pick_scan = scan_step && !scan_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_turn_q <= 1'b0;
    end else if (scan_step) begin
      scan_turn_q <= 1'b0;
    end else if (pick_rx && scan_want) begin
      scan_turn_q <= 1'b1;
    end
  end

  always_comb begin
    pick = '0;
    if (pick_rx) begin
      pick.rx = 1'b1;
      pick.bad = head_bad;
      pick.keep = head_i.hops >= cfg_i.hop_limit;
      pick.locked = head_locked_i;
      pick.beam = head_beam;
      pick.stream = head_stream;
      pick.slot = head_slot_i;
      pick.entry = head_entry_i;
      pick.fields = head_i;
      pick.next = head_follows ? head_next : next_q[head_beam][head_stream];
      pick.unit = head_i.timestamp[CountWidth-1:UnitShift];
      pick.unit_next = head_unit_next_i;
    end else begin
      pick.hold   = waiting_q[scan_beam_q][scan_stream_q] != '0;
      pick.beam   = scan_beam_q;
      pick.stream = scan_stream_q;
      pick.next   = next_q[scan_beam_q][scan_stream_q];
      pick.unit   = pick.next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_beam_q   <= '0;
      scan_stream_q <= '0;
    end else begin
      if (scan_step) begin
        if (32'(scan_stream_q) == NumStreams - 1) begin
          scan_stream_q <= '0;
          scan_beam_q   <= 32'(scan_beam_q) == NumBeams - 1 ? '0 : scan_beam_q + 1'b1;
        end else begin
          scan_stream_q <= scan_stream_q + 1'b1;
        end
      end
    end
  end

  // Move the candidates along, dropping the received ones behind a packet
  // that was not popped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], pick_rx || pick_scan};
      if (squash) begin
        for (int stage = 1; stage < Stages; stage++) begin
          if (held[stage].rx) begin
            valid_q[stage+1] <= 1'b0;
          end
        end
      end
    end
  end

  // Decide a received packet at its arrival count and a scan step at T. A
  // scan step also compares its unit with the arrival of a waiting packet.
  always_ff @(posedge clk_i) begin
    s1_q <= pick;
    time_q <= pick_rx ? head_arrival_i : time_i.count;
    unit_time_q <= pick_rx ? head_arrival_i : hold_time;
    s2_q <= s1_q;
    s3_q <= s2_q;
    s4_q <= s3_q;
    s5_q <= s4_q;
  end

  // Check the candidate against the time base and the settings
  ebc_ring_checks #(
      .NumStreams(NumStreams),
      .MaxLog2N  (MaxLog2N),
      .SkewRows  (SkewRows),
      .Dir       (Dir)
  ) u_checks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .stream_sw_i (stream_sw_i),
      .beam_sw_i   (beam_sw_i),
      .valid_i     (valid_q[1]),
      .time_i      (time_q),
      .unit_time_i (unit_time_q),
      .beam_i      (s1_q.beam),
      .stream_i    (s1_q.stream),
      .next_i      (s1_q.next),
      .unit_i      (s1_q.unit),
      .s2_next_i   (s2_q.next),
      .s2_unit_i   (s2_q.unit),
      .s3_stream_i (s3_q.stream),
      .s3_next_i   (s3_q.next),
      .s3_unit_i   (s3_q.unit),
      .s4_fields_i (s4_q.fields),
      .stat_valid_o(stat_valid_o),
      .stat_req_o  (stat_req_o),
      .stat_rsp_i  (stat_rsp_i),
      .cmp_valid_o (cmp_valid),
      .cfg_o       (s5_cfg_q),
      .inc_o       (s5_inc_q),
      .due_o       (s5_due_q),
      .hold_due_o  (s5_hold_due_q),
      .late_o      (s5_late_q),
      .time_late_o (s5_time_late_q),
      .same_o      (s5_same_q),
      .ready_o     (s5_ready_p_q),
      .match_o     (s5_match_q)
  );

  // Check the guessed next of a received packet against the flow table, and
  // against the decision in stage 5, which is only written at this edge
  always_ff @(posedge clk_i) begin
    s5_table_same_q <= s4_q.next == next_q[s4_q.beam][s4_q.stream];
    s5_after_same_q <= s4_q.next == s5_inc_q;
    s5_behind_q <= valid_q[Stages] && s5_q.beam == s4_q.beam && s5_q.stream == s4_q.stream;
  end

  // Compare the hops with the hop limit a stage early, so that no path runs
  // from cfg_i to the drop events
  always_ff @(posedge clk_i) begin
    s5_hop_limit_q <= s4_q.fields.hops >= cfg_i.hop_limit;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q <= 1'b0;
    end else begin
      commit_q <= commit;
    end
  end

  assign s5_stale = s5_behind_q && commit_q ? !s5_after_same_q : !s5_table_same_q;

  // Settings fields that no check reads
  assign unused_fields = ^{time_i.slot, s5_cfg_q, arrive_fields_i};

  // Header of a unit made here
  always_comb begin
    local_fields = '0;
    local_fields.beam = 8'(s5_q.beam);
    local_fields.stream = 8'(s5_q.stream);
    local_fields.timestamp = {s5_q.next, UnitShift'(0)};
    local_fields.log2n = 8'(s5_cfg_q.log2n_n);
    local_fields.chunk = s5_cfg_q.chunk_n;
    local_fields.beam_epoch = s5_cfg_q.beam_epoch_n;
    local_fields.stream_epoch = s5_cfg_q.stream_epoch_n;
  end

  // Decide one candidate
  always_comb begin
    ring_job_t job;

    commit = 1'b0;
    replay = 1'b0;
    due_pass = 1'b0;
    catch_pass = 1'b0;
    catch_generate = 1'b0;
    pop_o = 1'b0;
    release_o = 1'b0;
    release_slot_o = s5_q.slot;
    drop_o = '0;
    generated_o = 1'b0;
    skip_o = 1'b0;
    job_valid_o = 1'b0;

    job = '0;
    job.slot = s5_q.slot;
    job.stream = StreamIdWidth'(s5_q.stream);
    job.log2n = s5_cfg_q.log2n_n;
    job.fmt = s5_cfg_q.fmt_n;
    job.phase = s5_cfg_q.phase_n;
    job.step = s5_cfg_q.step_n;
    job.tail = s5_cfg_q.role_n == RoleTail;
    job.fields = local_fields;

    if (valid_q[Stages] && s5_q.rx) begin
      if (!s5_q.bad && s5_stale) begin
        replay = 1'b1;
      end else if (!s5_q.bad && s5_q.locked && s5_due_q && !catching_q) begin
        due_pass = 1'b1;
        commit   = 1'b1;
        if (s5_cfg_q.member_n) begin
          job_valid_o = 1'b1;
          generated_o = 1'b1;
          job.rows = 1'b1;
          job.local_rows = s5_cfg_q.present_n;
          job.fields.contributors = s5_cfg_q.present_n ? 8'd1 : 8'd0;
          job.fields.flags[RingFlagBlank] = !s5_cfg_q.present_n;
        end
      end else if (s5_hop_limit_q) begin
        drop_o[DropHops] = 1'b1;
      end else if (s5_q.bad) begin
        drop_o[DropMismatch] = 1'b1;
      end else if (s5_q.locked && s5_time_late_q) begin
        drop_o[DropLate] = 1'b1;
      end else if (s5_cfg_q.role_p == RoleOff) begin
        job_valid_o = 1'b1;
        job.tail = 1'b0;
        job.rows = s5_q.fields.kind == 8'(RingData);
        job.up_rows = job.rows;
        job.fields = s5_q.fields;
        job.fields.hops = s5_q.fields.hops + 1'b1;
      end else if (s5_cfg_q.role_p == RoleHead || s5_cfg_q.dir_p != Dir) begin
        drop_o[DropMismatch] = 1'b1;
      end else if (!s5_q.locked) begin
        drop_o[DropEarly] = 1'b1;
      end else if (s5_late_q) begin
        drop_o[DropLate] = 1'b1;
      end else if (!s5_ready_p_q) begin
        drop_o[DropEarly] = 1'b1;
      end else if (!s5_match_q) begin
        drop_o[DropMismatch] = 1'b1;
      end else if (!s5_same_q) begin
        commit = 1'b1;
        catch_pass = 1'b1;
        if (s5_cfg_q.member_n) begin
          job_valid_o = 1'b1;
          if (!caught_q) begin
            catch_generate = 1'b1;
            generated_o = 1'b1;
            job.rows = 1'b1;
            job.local_rows = s5_cfg_q.present_n;
            job.fields.contributors = s5_cfg_q.present_n ? 8'd1 : 8'd0;
            job.fields.flags[RingFlagBlank] = !s5_cfg_q.present_n;
          end else begin
            skip_o = 1'b1;
            job.fields.kind = 8'(RingSkip);
            job.fields.flags[RingFlagSkip] = 1'b1;
          end
        end
      end else begin
        commit = 1'b1;
        job_valid_o = 1'b1;
        if (s5_q.fields.kind == 8'(RingSkip)) begin
          job.fields = s5_q.fields;
          job.fields.hops = s5_q.fields.hops + 1'b1;
        end else if (s5_cfg_q.present_n) begin
          job.rows = 1'b1;
          job.local_rows = 1'b1;
          job.up_rows = 1'b1;
          job.fields.contributors = s5_q.fields.contributors + 1'b1;
          job.fields.flags = s5_q.fields.flags;
          job.fields.hops = s5_q.fields.hops + 1'b1;
        end else begin
          job.rows = 1'b1;
          job.up_rows = 1'b1;
          job.fields = s5_q.fields;
          job.fields.flags[RingFlagBlank] = 1'b1;
          job.fields.hops = s5_q.fields.hops + 1'b1;
        end
      end
      pop_o = !replay && !due_pass && (!commit || s5_same_q);
      release_o = pop_o && !job.up_rows && s5_q.fields.kind != 8'(RingSkip);
    end else if (valid_q[Stages] && tracking_q && s5_due_q && !(s5_q.hold && !s5_hold_due_q)) begin
      commit = 1'b1;
      if (s5_cfg_q.member_n) begin
        job_valid_o = 1'b1;
        generated_o = 1'b1;
        job.rows = 1'b1;
        job.local_rows = s5_cfg_q.present_n;
        job.fields.contributors = s5_cfg_q.present_n ? 8'd1 : 8'd0;
        job.fields.flags[RingFlagBlank] = !s5_cfg_q.present_n;
      end
    end

    job_o = job;
  end

  assign squash   = valid_q[Stages] && s5_q.rx && !pop_o;
  assign rewind_o = squash;

  // Generate only the first unit of a gap, and take units due at the
  // arrival only ahead of the first catch-up pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      caught_q   <= 1'b0;
      catching_q <= 1'b0;
    end else if (pop_o) begin
      caught_q   <= 1'b0;
      catching_q <= 1'b0;
    end else begin
      if (catch_generate) begin
        caught_q <= 1'b1;
      end
      if (catch_pass) begin
        catching_q <= 1'b1;
      end
    end
  end

  `EBC_ASSERT_INIT(flows_fit_a, NumStreams >= 1 && NumStreams <= MaxStreams)
  `EBC_ASSERT_INIT(units_split_a, HighUnitBits <= Half && ReadyUnits >= 2)
  `EBC_ASSERT_INIT(space_fits_a, JobDepth < (1 << $bits(pick_space_t)))
  `EBC_ASSERT_NEVER(job_overflow_a, job_valid_o && job_space_i == '0, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(scan_and_rx_a, pick_rx && pick_scan, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(pop_not_oldest_a, pop_o && s5_q.entry != oldest_entry_i, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(commit_while_init_a, commit && init_q != '0, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(due_after_catch_a, due_pass && catching_q, clk_i, rst_ni)
  `EBC_ASSERT_NEVER(waiting_wrap_a, pop_o && !s5_q.bad && waiting_q[s5_q.beam][s5_q.stream] == '0,
                    clk_i, rst_ni)
  `EBC_ASSERT_NEVER(stat_cmp_skew_a, valid_q[3] && !cmp_valid, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(job_valid_known_a, job_valid_o, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(pop_known_a, pop_o, clk_i, rst_ni)

endmodule
