// Ring direction engine, unit checks

module ebc_ring_checks #(
    parameter int unsigned        NumStreams = 4,
    parameter int unsigned        MaxLog2N   = 13,
    parameter int unsigned        SkewRows   = 1024,
    parameter ebc_pkg::ring_dir_e Dir        = ebc_pkg::DirEast
) (
    input  logic                                                                  clk_i,
    input  logic                                                                  rst_ni,
    input  ebc_pkg::stream_sw_t     [                             NumStreams-1:0] stream_sw_i,
    input  ebc_pkg::beam_sw_t       [                      ebc_pkg::NumBeams-1:0] beam_sw_i,
    input  logic                                                                  valid_i,
    input  ebc_pkg::count_t                                                       time_i,
    input  ebc_pkg::count_t                                                       unit_time_i,
    input  logic                    [              $clog2(ebc_pkg::NumBeams)-1:0] beam_i,
    input  logic                    [$clog2(NumStreams > 1 ? NumStreams : 2)-1:0] stream_i,
    input  ebc_ring_pkg::unit_t                                                   next_i,
    input  ebc_ring_pkg::unit_t                                                   unit_i,
    input  ebc_ring_pkg::unit_t                                                   s2_next_i,
    input  ebc_ring_pkg::unit_t                                                   s2_unit_i,
    input  logic                    [$clog2(NumStreams > 1 ? NumStreams : 2)-1:0] s3_stream_i,
    input  ebc_ring_pkg::unit_t                                                   s3_next_i,
    input  ebc_ring_pkg::unit_t                                                   s3_unit_i,
    input  ebc_pkg::ring_hdr_t                                                    s4_fields_i,
    output logic                                                                  stat_valid_o,
    output ebc_pkg::skew_stat_req_t                                               stat_req_o,
    input  ebc_pkg::skew_stat_rsp_t                                               stat_rsp_i,
    output logic                                                                  cmp_valid_o,
    output ebc_ring_pkg::unit_cfg_t                                               cfg_o,
    output ebc_ring_pkg::unit_t                                                   inc_o,
    output logic                                                                  due_o,
    output logic                                                                  hold_due_o,
    output logic                                                                  late_o,
    output logic                                                                  time_late_o,
    output logic                                                                  same_o,
    output logic                                                                  ready_o,
    output logic                                                                  match_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;
  import ebc_ring_pkg::*;

  localparam int unsigned StreamIdWidth = $bits(stream_id_t);
  localparam int unsigned UnitShift = $clog2(ChunkSamples);
  localparam int unsigned UnitWidth = $bits(unit_t);
  localparam int unsigned BeamIdWidth = $clog2(NumBeams);
  localparam int unsigned StreamWidth = NumStreams > 1 ? $clog2(NumStreams) : 1;
  localparam int unsigned ReadyMargin = 2 * (1 << MaxLog2N) + RingReadyMargin;
  localparam int unsigned LateMargin = ReadyMargin + ring_delay_limit(MaxLog2N, SkewRows);
  localparam int unsigned LowUnitBits = 28;
  localparam int unsigned HighUnitBits = UnitWidth - LowUnitBits;
  localparam int unsigned Half = CountWidth / 2;

  typedef logic [BeamIdWidth-1:0] beam_id_t;
  typedef logic [StreamWidth-1:0] stream_index_t;

  // Subtracts and the next increment
  count_t                        next_count;
  count_t                        unit_count;
  logic          [       Half:0] next_low_q;
  logic          [       Half:0] unit_low_q;
  logic          [       Half:0] gap_low_q;
  logic          [     Half-1:0] time_high_q;
  logic          [     Half-1:0] unit_high_q;
  logic          [LowUnitBits:0] inc_low_q;
  count_t                        next_delta_q;
  count_t                        unit_delta_q;
  count_t                        gap_q;
  logic                          gap_low_zero_q;
  unit_t                         s3_inc_q;
  unit_t                         s4_inc_q;

  // Bank selection
  logic                          beam_p_valid;
  logic                          beam_p_next;
  beam_id_t                      beam_p_id;
  logic                          beam_n_valid;
  logic                          beam_n_next;
  beam_id_t                      beam_n_id;
  logic                          stream_p_valid;
  logic                          stream_p_next;
  stream_index_t                 stream_p_id;
  logic                          stream_n_valid;
  logic                          stream_n_next;
  stream_index_t                 stream_n_id;

  // Settings and the stage 4 results
  beam_cfg_t                     beam_p;
  beam_cfg_t                     beam_n;
  stream_cfg_t                   stream_p;
  stream_cfg_t                   stream_n;
  unit_cfg_t                     unit_cfg;
  unit_cfg_t                     s4_cfg_q;
  count_t                        s4_next_delta_q;
  count_t                        s4_unit_delta_q;
  logic                          s4_ready_q;
  logic                          s4_late_q;
  logic                          s4_same_q;
  logic                          s4_time_late_q;
  logic                          unused_fields;

  // Subtract the low halves
  assign next_count = {next_i, UnitShift'(0)};
  assign unit_count = {unit_i, UnitShift'(0)};

  always_ff @(posedge clk_i) begin
    unit_high_q <= unit_time_i[CountWidth-1:Half];
    next_low_q  <= {1'b0, time_i[Half-1:0]} - {1'b0, next_count[Half-1:0]};
    unit_low_q  <= {1'b0, unit_time_i[Half-1:0]} - {1'b0, unit_count[Half-1:0]};
    gap_low_q   <= {1'b0, unit_count[Half-1:0]} - {1'b0, next_count[Half-1:0]};
    time_high_q <= time_i[CountWidth-1:Half];
    inc_low_q   <= {1'b0, next_i[LowUnitBits-1:0]} + 1'b1;
  end

  // Subtract the high halves
  always_ff @(posedge clk_i) begin
    next_delta_q <= {
      time_high_q - s2_next_i[UnitWidth-1-:Half] - Half'(next_low_q[Half]), next_low_q[Half-1:0]
    };
    unit_delta_q <= {
      unit_high_q - s2_unit_i[UnitWidth-1-:Half] - Half'(unit_low_q[Half]), unit_low_q[Half-1:0]
    };
    gap_q <= {
      s2_unit_i[UnitWidth-1-:Half] - s2_next_i[UnitWidth-1-:Half] - Half'(gap_low_q[Half]),
      gap_low_q[Half-1:0]
    };
    gap_low_zero_q <= gap_low_q[Half-1:0] == '0;
    s3_inc_q <= {
      s2_next_i[UnitWidth-1:LowUnitBits] + HighUnitBits'(inc_low_q[LowUnitBits]),
      inc_low_q[LowUnitBits-1:0]
    };
  end

  // Pick the banks for the unit and for the next expected unit
  ebc_count_cmp #(
      .PayloadWidth(BeamIdWidth)
  ) u_beam_unit_cmp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid_i),
      .count_i   (unit_count),
      .pending_i (beam_sw_i[beam_i].pending),
      .at_i      (beam_sw_i[beam_i].at),
      .payload_i (beam_i),
      .valid_o   (beam_p_valid),
      .use_next_o(beam_p_next),
      .payload_o (beam_p_id)
  );

  ebc_count_cmp #(
      .PayloadWidth(BeamIdWidth)
  ) u_beam_next_cmp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid_i),
      .count_i   (next_count),
      .pending_i (beam_sw_i[beam_i].pending),
      .at_i      (beam_sw_i[beam_i].at),
      .payload_i (beam_i),
      .valid_o   (beam_n_valid),
      .use_next_o(beam_n_next),
      .payload_o (beam_n_id)
  );

  ebc_count_cmp #(
      .PayloadWidth(StreamWidth)
  ) u_stream_unit_cmp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid_i),
      .count_i   (unit_count),
      .pending_i (stream_sw_i[stream_i].pending),
      .at_i      (stream_sw_i[stream_i].at),
      .payload_i (stream_i),
      .valid_o   (stream_p_valid),
      .use_next_o(stream_p_next),
      .payload_o (stream_p_id)
  );

  ebc_count_cmp #(
      .PayloadWidth(StreamWidth)
  ) u_stream_next_cmp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid_i),
      .count_i   (next_count),
      .pending_i (stream_sw_i[stream_i].pending),
      .at_i      (stream_sw_i[stream_i].at),
      .payload_i (stream_i),
      .valid_o   (stream_n_valid),
      .use_next_o(stream_n_next),
      .payload_o (stream_n_id)
  );

  assign cmp_valid_o = beam_p_valid;

  // Ask for the chunk state of the next expected unit
  assign stat_valid_o = valid_i;
  assign stat_req_o = '{stream: StreamIdWidth'(stream_i), timestamp: next_count};

  // Read the settings of both units
  assign beam_p = beam_p_next ? beam_sw_i[beam_p_id].next : beam_sw_i[beam_p_id].cur;
  assign beam_n = beam_n_next ? beam_sw_i[beam_n_id].next : beam_sw_i[beam_n_id].cur;
  assign stream_p = stream_p_next ? stream_sw_i[stream_p_id].next : stream_sw_i[stream_p_id].cur;
  assign stream_n = stream_n_next ? stream_sw_i[stream_n_id].next : stream_sw_i[stream_n_id].cur;

  function automatic logic [7:0] chunk_of(logic [3:0] unit_low, log2n_t log2n);
    logic [3:0] mask;
    mask = log2n > log2n_t'(UnitShift) ? 4'((1 << (log2n - log2n_t'(UnitShift))) - 1) : 4'd0;
    return 8'(unit_low & mask);
  endfunction

  always_comb begin
    logic [15:0] delay;

    unit_cfg.role_p = beam_p.role;
    unit_cfg.dir_p = beam_p.dir;
    unit_cfg.beam_epoch_p = beam_p.epoch;
    unit_cfg.stream_epoch_p = stream_p.epoch;
    unit_cfg.log2n_p = stream_p.log2n;
    unit_cfg.chunk_p = chunk_of(s3_unit_i[3:0], stream_p.log2n);

    unit_cfg.role_n = beam_n.role;
    unit_cfg.member_n = beam_n.role != RoleOff && beam_n.dir == Dir;
    unit_cfg.fmt_n = beam_n.out_fmt;
    unit_cfg.beam_epoch_n = beam_n.epoch;
    unit_cfg.stream_epoch_n = stream_n.epoch;
    unit_cfg.log2n_n = stream_n.log2n;
    unit_cfg.chunk_n = chunk_of(s3_next_i[3:0], stream_n.log2n);
    unit_cfg.phase_n = beam_n.phase[s3_stream_i];
    unit_cfg.step_n = beam_n.phase_step[s3_stream_i];
    unit_cfg.present_n = stream_n.enable && stat_rsp_i.complete && stat_rsp_i.flags == '0;

    delay = '0;
    if (unit_cfg.member_n) begin
      delay = beam_n.role == RoleHead ? beam_n.launch_delay : beam_n.deadline;
    end
    unit_cfg.threshold_n = 18'(ReadyMargin) + 18'(delay);
  end

  always_ff @(posedge clk_i) begin
    s4_cfg_q <= unit_cfg;
    s4_inc_q <= s3_inc_q;
    s4_next_delta_q <= next_delta_q;
    s4_unit_delta_q <= unit_delta_q;
    s4_ready_q <= !unit_delta_q[CountWidth-1] &&
        (unit_delta_q[CountWidth-2:Half] != '0 || unit_delta_q[Half-1:0] >= Half'(ReadyMargin));
    s4_late_q <= gap_q[CountWidth-1];
    s4_same_q <= gap_low_zero_q && gap_q[CountWidth-1:Half] == '0;
    s4_time_late_q <= !unit_delta_q[CountWidth-1] &&
        (unit_delta_q[CountWidth-2:Half] != '0 || unit_delta_q[Half-1:0] >= Half'(LateMargin));
  end

  // Compare with the deadline and the local settings
  always_ff @(posedge clk_i) begin
    cfg_o <= s4_cfg_q;
    inc_o <= s4_inc_q;
    ready_o <= s4_ready_q;
    late_o <= s4_late_q;
    same_o <= s4_same_q;
    time_late_o <= s4_time_late_q;
    due_o <= !s4_next_delta_q[CountWidth-1] && (s4_next_delta_q[CountWidth-2:Half] != '0 ||
                                               s4_next_delta_q[Half-1:0] >=
                                               Half'(s4_cfg_q.threshold_n));
    hold_due_o <= !s4_unit_delta_q[CountWidth-1] &&
        (s4_unit_delta_q[CountWidth-2:Half] != '0 ||
         s4_unit_delta_q[Half-1:0] >= Half'(s4_cfg_q.threshold_n));
    match_o <= s4_cfg_q.beam_epoch_p == s4_fields_i.beam_epoch &&
        s4_cfg_q.stream_epoch_p == s4_fields_i.stream_epoch &&
        8'(s4_cfg_q.log2n_p) == s4_fields_i.log2n && s4_cfg_q.chunk_p == s4_fields_i.chunk;
  end

  // Settings fields that no check reads
  assign unused_fields = ^{
      beam_p, stream_p, stream_n, s2_next_i, s2_unit_i, s3_next_i, s3_unit_i, s4_fields_i
  };

  `EBC_ASSERT_NEVER(cmp_skew_a, {beam_n_valid, stream_p_valid, stream_n_valid} != {3{beam_p_valid}},
                    clk_i, rst_ni)

endmodule
