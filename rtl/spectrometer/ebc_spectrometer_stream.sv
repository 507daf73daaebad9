// Spectrometer of one stream

module ebc_spectrometer_stream #(
    parameter int unsigned MaxLog2N = 13
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  ebc_pkg::count_t      ref_i,
    input  ebc_pkg::stream_sw_t  sw_i,
    input  logic                 chan_valid_i,
    input  ebc_pkg::chan_t       chan_i,
    input  ebc_pkg::ecc_inject_t inject_i,
    output logic                 init_done_o,
    output ebc_pkg::ecc_event_t  ecc_o,
    output logic                 out_valid_o,
    output ebc_pkg::spec_out_t   out_o,
    output logic                 dump_o
);

  `include "ebc_assert.svh"

  import ebc_pkg::*;

  localparam int unsigned MaxLength = 1 << MaxLog2N;
  localparam int unsigned Depth = MaxLength * 7 / 8;
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned WordWidth = $bits(spec_word_t);
  localparam int unsigned ChannelWidth = 13;
  localparam int unsigned PositionWidth = $clog2(ChunkChannels);
  localparam int unsigned LaneStages = 8;
  localparam int unsigned MidWidth = 32 - IndexWidth;
  localparam logic [PositionWidth-1:0] LastPosition = PositionWidth'(ChunkChannels - 1);
  localparam logic [PositionWidth-1:0] LastShortPosition = PositionWidth'(ChunkChannels / 2 - 1);

  // Channel fields carried to the accumulator
  typedef struct packed {
    logic                    valid;
    logic                    start;
    log2n_t                  log2n;
    logic [15:0]             epoch;
    logic [ChannelWidth-1:0] channel;
    frame_flags_t            flags;
    logic                    saturated;
    cplx8_t                  c8;
  } lane_t;

  // Settings that decide where an integration ends
  typedef struct packed {
    logic        enable;
    logic        integrate;
    log2n_t      log2n;
    logic [15:0] frames;
  } key_t;

  typedef struct packed {
    key_t        key;
    logic [15:0] last_index;
  } limit_t;

  typedef struct packed {
    limit_t current;
    limit_t next;
  } limit_pair_t;

  lane_t                            lane_q           [LaneStages+1];
  count_t                           ref0_q;
  index_t                           frame_low0_q;

  // Frame count pipeline
  logic                             borrow1_q;
  logic         [     MidWidth-1:0] mid1_q;
  logic         [             31:0] high1_q;
  index_t                           low1_q;
  logic                             borrow2_q;
  logic         [     MidWidth-1:0] mid2_q;
  logic         [             31:0] high2_q;
  index_t                           low2_q;
  count_t                           frame3_q;
  count_t                           frame4_q;
  logic                             carry4_q;
  logic         [             31:0] end_low4_q;
  count_t                           frame5_q;
  count_t                           end5_q;
  count_t                           frame6_q;
  count_t                           frame7_q;

  key_t                             current_key;
  key_t                             next_key;
  limit_pair_t                      limit_pair;
  limit_pair_t                      pair7;
  logic                             use_next7;
  logic                             end_next7;
  logic                             cmp_valid7;
  logic                             end_valid7;
  logic                             end_unused;
  limit_t                           this_limit;
  key_t                             follow_key;

  // Integration state
  logic                             synced_q;
  logic         [             15:0] frames_q;
  logic         [             15:0] accumulated_q;
  logic         [             15:0] left_q;
  frame_flags_t                     flags_q;
  count_t                           start_q;
  logic         [             15:0] epoch_q;

  logic                             decide;
  logic                             open;
  logic                             flagged;
  logic                             switch_end;
  logic                             last_frame;
  logic         [             15:0] accumulated_next;
  logic         [             15:0] left_next;
  frame_flags_t                     flags_next;
  count_t                           start_next;
  logic         [             15:0] epoch_next;

  // Mode of the frame in the accumulator
  logic                             frame_add_q;
  logic                             frame_last_q;
  spec_hdr_t                        header_q;

  // Accumulator pipeline
  logic                             access8;
  logic                             access9_q;
  logic                             add9_q;
  logic                             mark9_q;
  logic                             last9_q;
  logic                             saturated9_q;
  logic         [    AddrWidth-1:0] addr9_q;
  logic         [             15:0] square_re9_q;
  logic         [             15:0] square_im9_q;
  logic                             access10_q;
  logic                             add10_q;
  logic                             mark10_q;
  logic                             last10_q;
  logic                             saturated10_q;
  logic         [    AddrWidth-1:0] addr10_q;
  logic         [             15:0] power10_q;
  logic                             access11_q;
  logic                             last11_q;
  logic         [    AddrWidth-1:0] addr11_q;
  spec_word_t                       word11_q;
  spec_word_t                       base10;

  logic                             prev_valid_q;
  logic         [ ChannelWidth-1:0] prev_channel_q;
  logic         [PositionWidth-1:0] position_q;
  logic         [              3:0] chunk_q;
  logic         [PositionWidth-1:0] position_next;
  logic         [              3:0] chunk_next;

  logic                             ram_init_done;
  logic                             ram_rd_valid;
  logic         [    WordWidth-1:0] ram_rd_data;
  ecc_event_t                       ram_err;

  // Take channels once the RAM is clear, and note the low bits of the frame count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q[0] <= '0;
      ref0_q <= '0;
      frame_low0_q <= '0;
    end else begin
      lane_q[0].valid <= chan_valid_i && ram_init_done;
      lane_q[0].start <= chan_i.channel == '0;
      lane_q[0].log2n <= chan_i.log2n;
      lane_q[0].epoch <= chan_i.epoch;
      lane_q[0].channel <= chan_i.channel;
      lane_q[0].flags <= chan_i.flags;
      lane_q[0].saturated <= chan_i.saturated;
      lane_q[0].c8 <= chan_i.c8;
      ref0_q <= ref_i;
      // At N = 256 a chunk holds two frames and the second starts without chunk_first
      frame_low0_q <= (chan_i.chunk_index & (index_t'('1) << chan_i.log2n)) |
          (index_t'(chan_i.log2n == log2n_t'(Log2NMin) && !chan_i.chunk_first) << Log2NMin);
    end
  end

  // Delay the channels while the frame is decided
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 1; stage <= LaneStages; stage++) begin
        lane_q[stage] <= '0;
      end
    end else begin
      for (int stage = 1; stage <= LaneStages; stage++) begin
        lane_q[stage] <= lane_q[stage-1];
      end
    end
  end

  // Rebuild the frame count below the reference
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      borrow1_q <= 1'b0;
      mid1_q <= '0;
      high1_q <= '0;
      low1_q <= '0;
      borrow2_q <= 1'b0;
      mid2_q <= '0;
      high2_q <= '0;
      low2_q <= '0;
      frame3_q <= '0;
    end else begin
      borrow1_q <= frame_low0_q > ref0_q[IndexWidth-1:0];
      mid1_q <= ref0_q[31:IndexWidth];
      high1_q <= ref0_q[63:32];
      low1_q <= frame_low0_q;
      {borrow2_q, mid2_q} <= {1'b0, mid1_q} - (MidWidth + 1)'(borrow1_q);
      high2_q <= high1_q;
      low2_q <= low1_q;
      frame3_q <= {high2_q - 32'(borrow2_q), mid2_q, low2_q};
    end
  end

  // Form the count of the next frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame4_q <= '0;
      carry4_q <= 1'b0;
      end_low4_q <= '0;
      frame5_q <= '0;
      end5_q <= '0;
      frame6_q <= '0;
      frame7_q <= '0;
    end else begin
      frame4_q <= frame3_q;
      {carry4_q, end_low4_q} <= {1'b0, frame3_q[31:0]} + 33'(1 << lane_q[3].log2n);
      frame5_q <= frame4_q;
      end5_q <= {frame4_q[63:32] + 32'(carry4_q), end_low4_q};
      frame6_q <= frame5_q;
      frame7_q <= frame6_q;
    end
  end

  // Find each bank's integration length, at least 8,192 samples
  function automatic limit_t limit_of(key_t key);
    logic   [15:0] shortest;
    limit_t        limit;
    shortest = 16'(SpecMinSamples >> key.log2n);
    limit.key = key;
    limit.last_index = (key.frames > shortest ? key.frames : shortest) - 16'd1;
    return limit;
  endfunction

  assign current_key = '{
          enable: sw_i.cur.enable,
          integrate: sw_i.cur.spec_enable,
          log2n: sw_i.cur.log2n,
          frames: sw_i.cur.spec_frames
      };
  assign next_key = '{
          enable: sw_i.next.enable,
          integrate: sw_i.next.spec_enable,
          log2n: sw_i.next.log2n,
          frames: sw_i.next.spec_frames
      };
  assign limit_pair = '{current: limit_of(current_key), next: limit_of(next_key)};

  // Compare this frame and the next one with the switch count
  ebc_count_cmp #(
      .PayloadWidth($bits(limit_pair_t))
  ) u_cmp_frame (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (lane_q[5].valid),
      .count_i   (frame5_q),
      .pending_i (sw_i.pending),
      .at_i      (sw_i.at),
      .payload_i (limit_pair),
      .valid_o   (cmp_valid7),
      .use_next_o(use_next7),
      .payload_o (pair7)
  );

  ebc_count_cmp #(
      .PayloadWidth(1)
  ) u_cmp_end (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (lane_q[5].valid),
      .count_i   (end5_q),
      .pending_i (sw_i.pending),
      .at_i      (sw_i.at),
      .payload_i (1'b0),
      .valid_o   (end_valid7),
      .use_next_o(end_next7),
      .payload_o (end_unused)
  );

  // Decide the frame on its first channel
  assign this_limit = use_next7 ? pair7.next : pair7.current;
  assign follow_key = end_next7 ? pair7.next.key : pair7.current.key;
  assign decide = lane_q[7].valid && lane_q[7].start && this_limit.key.integrate;
  assign open = frames_q == '0;
  assign flagged = lane_q[7].flags != '0;
  assign switch_end = follow_key != this_limit.key;
  assign last_frame = frames_q >= this_limit.last_index || switch_end;

  assign accumulated_next = (open ? 16'd0 : accumulated_q) + 16'(!flagged);
  assign left_next = (open ? 16'd0 : left_q) + 16'(flagged);
  assign flags_next = (open ? frame_flags_t'('0) : flags_q) | (flagged ? lane_q[7].flags : '0);
  assign start_next = open ? frame7_q : start_q;
  assign epoch_next = open ? lane_q[7].epoch : epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      synced_q <= 1'b0;
      frames_q <= '0;
      accumulated_q <= '0;
      left_q <= '0;
      flags_q <= '0;
      start_q <= '0;
      epoch_q <= '0;
      frame_add_q <= 1'b0;
      frame_last_q <= 1'b0;
      header_q <= '0;
      dump_o <= 1'b0;
    end else begin
      dump_o <= decide && last_frame;

      // A frame of a stream that does not integrate touches nothing
      if (lane_q[7].valid && lane_q[7].start) begin
        synced_q <= 1'b1;
        frame_add_q <= 1'b0;
        frame_last_q <= 1'b0;
      end
      if (decide) begin
        frame_add_q <= !flagged;
        frame_last_q <= last_frame;
        accumulated_q <= accumulated_next;
        left_q <= left_next;
        flags_q <= flags_next;
        start_q <= start_next;
        epoch_q <= epoch_next;
        frames_q <= last_frame ? 16'd0 : frames_q + 16'd1;
        if (last_frame) begin
          header_q.timestamp <= start_next;
          header_q.log2n <= lane_q[7].log2n;
          header_q.chunk <= '0;
          header_q.epoch <= epoch_next;
          header_q.flags <= {2'b00, switch_end && frames_q < this_limit.last_index, 5'(flags_next)};
          header_q.frames <= accumulated_next;
          header_q.left_out <= left_next;
        end
      end
    end
  end

  // Read the word of every channel that is added, marked or dumped
  assign access8 = lane_q[8].valid && synced_q && (frame_add_q || frame_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access9_q <= 1'b0;
      add9_q <= 1'b0;
      mark9_q <= 1'b0;
      last9_q <= 1'b0;
      saturated9_q <= 1'b0;
      addr9_q <= '0;
      square_re9_q <= '0;
      square_im9_q <= '0;
    end else begin
      access9_q <= access8;
      add9_q <= frame_add_q && lane_q[8].flags == '0;
      mark9_q <= frame_add_q && lane_q[8].flags != '0;
      last9_q <= frame_last_q;
      saturated9_q <= lane_q[8].saturated;
      addr9_q <= AddrWidth'(lane_q[8].channel);
      square_re9_q <= 16'(16'(lane_q[8].c8.re) * 16'(lane_q[8].c8.re));
      square_im9_q <= 16'(16'(lane_q[8].c8.im) * 16'(lane_q[8].c8.im));
    end
  end

  // Sum the power while the read is in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access10_q <= 1'b0;
      add10_q <= 1'b0;
      mark10_q <= 1'b0;
      last10_q <= 1'b0;
      saturated10_q <= 1'b0;
      addr10_q <= '0;
      power10_q <= '0;
    end else begin
      access10_q <= access9_q;
      add10_q <= add9_q;
      mark10_q <= mark9_q;
      last10_q <= last9_q;
      saturated10_q <= saturated9_q;
      addr10_q <= addr9_q;
      power10_q <= square_re9_q + square_im9_q;
    end
  end

  // Add to the stored word. A double-bit error restarts the word from this
  // frame and marks it incomplete, because its old value cannot be trusted.
  assign base10 = ram_err.ded ? spec_word_t'('0) : spec_word_t'(ram_rd_data);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access11_q <= 1'b0;
      last11_q   <= 1'b0;
      addr11_q   <= '0;
      word11_q   <= '0;
    end else begin
      access11_q <= access10_q;
      last11_q <= last10_q;
      addr11_q <= addr10_q;
      word11_q.power <= base10.power + (add10_q ? SpecPowerWidth'(power10_q) : '0);
      word11_q.saturations <= base10.saturations + SpecCountWidth'(add10_q && saturated10_q);
      word11_q.incomplete <= base10.incomplete || mark10_q || ram_err.ded;
    end
  end

  // Number the dumped words within their chunk
  always_comb begin
    if (addr11_q == '0) begin
      position_next = '0;
      chunk_next = '0;
    end else if (position_q == LastPosition) begin
      position_next = '0;
      chunk_next = chunk_q + 4'd1;
    end else begin
      position_next = position_q + 1'b1;
      chunk_next = chunk_q;
    end
  end

  // Write back, or clear and send on the last frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '0;
      chunk_q <= '0;
      out_valid_o <= 1'b0;
      out_o <= '0;
    end else begin
      out_valid_o <= access11_q && last11_q;
      if (access11_q && last11_q) begin
        position_q <= position_next;
        chunk_q <= chunk_next;
        out_o.chunk_first <= position_next == '0;
        out_o.chunk_last <= position_next == LastPosition ||
            (header_q.log2n == log2n_t'(Log2NMin) && position_next == LastShortPosition);
        out_o.header <= header_q;
        out_o.header.chunk <= chunk_next;
        out_o.word <= word11_q;
      end
    end
  end

  // Remember the last channel for the order check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q   <= 1'b0;
      prev_channel_q <= '0;
    end else if (lane_q[8].valid) begin
      prev_valid_q   <= 1'b1;
      prev_channel_q <= lane_q[8].channel;
    end
  end

  ebc_ram_1r1w #(
      .DataWidth(WordWidth),
      .Depth    (Depth),
      .Group    (RamSpectrum)
  ) u_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inject_i   (inject_i),
      .init_done_o(ram_init_done),
      .wr_en_i    (access11_q),
      .wr_addr_i  (addr11_q),
      .wr_data_i  (last11_q ? '0 : WordWidth'(word11_q)),
      .rd_en_i    (access8),
      .rd_addr_i  (AddrWidth'(lane_q[8].channel)),
      .rd_valid_o (ram_rd_valid),
      .rd_data_o  (ram_rd_data),
      .err_o      (ram_err)
  );

  assign init_done_o = ram_init_done;
  assign ecc_o = ram_err;

  // Fields this unit does not read
  logic unused_fields;
  assign unused_fields = ^{
    sw_i.cur, sw_i.next, chan_i, cmp_valid7, end_valid7, end_unused, lane_q[LaneStages].log2n
  };

  `EBC_ASSERT_INIT(depth_fits_channel_a, Depth <= (1 << ChannelWidth))
  `EBC_ASSERT(read_returns_a, access10_q == ram_rd_valid, clk_i, rst_ni)
  `EBC_ASSERT(channel_in_range_a, lane_q[8].valid |-> 32'(lane_q[8].channel) < Depth, clk_i, rst_ni)
  `EBC_ASSERT(
      channels_in_order_a,
      lane_q[8].valid && !lane_q[8].start && synced_q && prev_valid_q |-> lane_q[8].channel == prev_channel_q + 1'b1,
      clk_i, rst_ni)
  `EBC_ASSERT(compare_aligned_a, cmp_valid7 == lane_q[7].valid && end_valid7 == lane_q[7].valid,
              clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(out_valid_known_a, out_valid_o, clk_i, rst_ni)
  `EBC_ASSERT_KNOWN(dump_known_a, dump_o, clk_i, rst_ni)

endmodule
