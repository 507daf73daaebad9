// Output packetizer unit test

module tb_packetizer #(
    parameter int unsigned NumStreams = 4,
    parameter int unsigned MaxLog2N   = 13,
    parameter int unsigned SkewRows   = 1024,

    // Packets that a tail engine can hand over at once (P), the receive queue
    // of the build in the ring specification (Limits)
    parameter int unsigned BurstPackets = 128
);

  import ebc_pkg::*;

  localparam int unsigned ChunkPeriodCycles = ChunkSamples * SlotCycles / SlotsPerPeriod;

  // Beam banks and dump RAM on the error address, after the 256-word antenna RAM
  localparam int unsigned BankBeats = 2 * BurstPackets;
  localparam int unsigned DumpBeats = 128 * NumStreams;
  localparam int unsigned Bank0Base = OutFifoBeats;
  localparam int unsigned Bank1Base = OutFifoBeats + BankBeats;
  localparam int unsigned DumpBase = OutFifoBeats + 2 * BankBeats;

  // Channels of chunk ts leave the channel stage this many samples after ts
  localparam longint FeedLatency = longint'(ResamplerLatency) + 2 * (longint'(1) << MaxLog2N) + 23;

  // One expected or received antenna packet
  typedef struct {
    out_hdr_t     header;
    logic [511:0] payload[$];
  } packet_t;

  // Reference model of the packet stream, written from the output format
  class packet_model;
    packet_t open_packet[NumStreams];
    bit      is_open    [NumStreams];
    packet_t expected   [NumStreams] [$];
    int      made       [NumStreams];

    function void start(int stream, longint timestamp, out_fmt_e fmt, int log2n, int epoch,
                        logic [15:0] node);
      packet_t packet;
      int      beats;
      beats = fmt == FmtC8 ? AntennaBeatsC8 : AntennaBeatsC4;
      packet.header = '0;
      packet.header.kind = PktAntenna;
      packet.header.format = fmt == FmtC8 ? 4'd0 : 4'd1;
      packet.header.stream = 8'(stream);
      packet.header.log2n = 8'(log2n);
      packet.header.timestamp = count_t'(timestamp);
      packet.header.epoch = 16'(epoch);
      packet.header.node = node;
      packet.header.chunk = log2n <= 9 ? 8'd0 : 8'((timestamp % (longint'(1) << log2n)) / 512);
      packet.header.payload_beats = 8'(beats);
      for (int beat = 0; beat < beats; beat++) begin
        packet.payload.push_back('0);
      end
      open_packet[stream] = packet;
      is_open[stream] = 1'b1;
    endfunction

    function void add(int stream, int position, chan_t channel);
      if (!is_open[stream]) begin
        return;
      end
      open_packet[stream].header.flags |= 8'(channel.flags);
      if (channel.fmt == FmtC8) begin
        open_packet[stream].payload[position/32][16*(position%32)+:16] = channel.c8;
      end else begin
        open_packet[stream].payload[position/64][8*(position%64)+:8] = channel.c4;
      end
      if (position == ChunkChannels - 1) begin
        expected[stream].push_back(open_packet[stream]);
        made[stream]++;
        is_open[stream] = 1'b0;
      end
    endfunction

    function void forget(int stream);
      is_open[stream] = 1'b0;
    endfunction
  endclass

  // Regions of the output FIFO, in the order of the error addresses
  typedef enum int {
    RegionAntenna = 0,
    RegionBank0   = 1,
    RegionBank1   = 2,
    RegionDump    = 3
  } region_e;

  localparam int unsigned NumRegions = 4;

  // One packet offered to a region, in the order of its reservations
  typedef struct {
    longint cycle;
    int     stream;
    longint stamp;
    int     beats;
    int     phase;
    bit     received;
  } offer_t;

  // One beat that left the output
  typedef struct {
    longint cycle;
    int     region;
    bit     first;
    bit     last;
  } departure_t;

  // Step of the stimulus that offered a packet, for the drop listing
  int                           offer_phase     [NumRegions];

  logic                         clk;
  logic                         rst_n;
  timebase_t                    time_base;
  count_t                       count;
  int                           phase;
  logic        [          15:0] node_id;
  logic        [NumStreams-1:0] chan_valid;
  chan_t       [NumStreams-1:0] chan;
  logic                         tvalid;
  logic                         tready;
  logic        [         511:0] tdata;
  logic                         tlast;
  ecc_inject_t                  inject;
  logic                         init_done;
  ecc_event_t                   ecc;
  logic        [NumStreams-1:0] drop;
  tail_flit_t  [  NumLinks-1:0] tail;
  logic        [  NumLinks-1:0] beam_drop;
  logic        [NumStreams-1:0] spec_valid;
  spec_out_t   [NumStreams-1:0] spec;
  logic        [NumStreams-1:0] spec_drop;

  packet_model                  model;

  // Drive the tail and dump inputs through one variable per engine and stream.
  // The tasks of several engines or streams run in parallel, and their
  // nonblocking writes to bits of one packed vector can undo each other.
  tail_flit_t                   tail_drive      [  NumLinks];
  logic                         spec_valid_drive[NumStreams];
  spec_out_t                    spec_drive      [NumStreams];

  always_comb begin
    for (int engine = 0; engine < NumLinks; engine++) begin
      tail[engine] = tail_drive[engine];
    end
    for (int s = 0; s < NumStreams; s++) begin
      spec_valid[s] = spec_valid_drive[s];
      spec[s] = spec_drive[s];
    end
  end

  // Offers and departures per region, for the order and drop rules
  offer_t     offers       [NumRegions] [$];
  departure_t departures   [         $];
  int         last_received[NumRegions];
  region_e    out_region;

  // Error events on ecc_o, and the output counted by TLAST alone
  typedef struct {
    bit ded;
    int source;
    int addr;
  } ecc_seen_t;

  ecc_seen_t            ecc_seen           [         $];
  bit                   raw_output;
  int                   raw_beats;
  int                   raw_packets;

  // Stream settings of the feed
  bit                   enable             [NumStreams];
  out_fmt_e             fmt                [NumStreams];
  int                   log2n              [NumStreams];
  int                   epoch              [NumStreams];
  frame_flags_t         flags_a            [NumStreams];
  frame_flags_t         flags_b            [NumStreams];
  bit                   feeding;
  bit                   stop_request;
  bit                   clear_request;
  int                   cut_stream;
  int                   cut_after;
  bit                   cut_pending;
  bit                   cut_done;
  bit                   break_pending;
  bit                   break_done;
  int                   break_slots;
  int                   break_left;
  int                   closed_over_count;
  bit                   restart_pending;
  bit                   restart_done;
  int                   restart_after;
  bit                   refirst_pending;
  bit                   refirst_active;
  bit                   refirst_done;
  int                   refirst_position;
  bit                   pause_request;
  bit                   pause_done;
  int                   pause_at;
  int                   pause_slots;
  int                   pause_left;
  longint               feed_shift;

  // Pieces of chunks on each stream, fed on their own instead of the lockstep
  // feed. A piece shorter than a chunk is sent without its last channel, so
  // the first channel of the next piece closes it as void.
  typedef struct {
    int start;
    int channels;
    int hold_at;
    int hold_slots;
  } piece_t;

  piece_t                 piece_plan      [NumStreams] [$];
  bit                     piece_active;
  bit                     piece_request;
  bit                     piece_running;
  int                     piece_tick;
  int                     piece_slot;
  int                     piece_sent      [NumStreams];
  int                     piece_held      [NumStreams];
  longint                 piece_stamp;
  longint                 piece_last_cycle[NumStreams];
  logic  [NumStreams-1:0] piece_valid;
  chan_t [NumStreams-1:0] piece_chan;
  logic  [NumStreams-1:0] chan_valid_port;
  chan_t [NumStreams-1:0] chan_port;

  // Output side
  int                   ready_percent;
  bit                   ready_hold_low;
  packet_t              received;
  bit                   in_packet;
  int                   beats_left;
  int                   drops              [NumStreams];
  int                   missing            [NumStreams];
  int                   packets_seen       [NumStreams];
  int                   case_errors;
  int                   errors;
  int                   sec_events;
  logic         [512:0] last_beat;
  longint               cycle;
  longint               last_channel_cycle;
  longint               latency_min;
  longint               latency_max;
  bit                   last_stalled;

  initial clk = 1'b0;
  always #8 clk = ~clk;

  ebc_packetizer #(
      .NumStreams(NumStreams),
      .MaxLog2N  (MaxLog2N),
      .SkewRows  (SkewRows)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .time_i         (time_base),
      .node_id_i      (node_id),
      .chan_valid_i   (chan_valid_port),
      .chan_i         (chan_port),
      .tail_i         (tail),
      .spec_valid_i   (spec_valid),
      .spec_i         (spec),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tlast_o (tlast),
      .inject_i       (inject),
      .init_done_o    (init_done),
      .ecc_o          (ecc),
      .drop_o         (drop),
      .beam_drop_o    (beam_drop),
      .spec_drop_o    (spec_drop)
  );

  // Advance the time base in cycles 0, 2, 4 and 6 of every seven
  initial begin
    phase = 0;
    count = 64'h0000_07a1_2000_0000 + 64'($urandom_range(1 << 20, 0));
  end

  always @(posedge clk) begin
    phase <= phase == 6 ? 0 : phase + 1;
    if (phase % 2 == 0) begin
      count <= count + 1;
    end
  end

  assign time_base = '{locked: 1'b1, slot: phase % 2 == 0, count: count};

  // Feed four streams in lockstep, seven of every eight slots
  always @(posedge clk) begin
    longint offset;
    longint timestamp;
    int     position;
    chan_valid <= '0;

    // Hold the feed for a number of slots and resume where it stopped
    if (time_base.slot && pause_left > 0) begin
      pause_left--;
      feed_shift++;
    end else if (time_base.slot) begin
      offset = (longint'(time_base.count) - FeedLatency - feed_shift) % ChunkSamples;
      timestamp = longint'(time_base.count) - FeedLatency - feed_shift - offset;
      // Send the chunk again from its first channel after a few channels
      if (restart_pending && feeding && offset == restart_after) begin
        restart_pending = 1'b0;
        restart_done = 1'b1;
        feed_shift += restart_after;
        offset = 0;
        $display("  chunk at %h sent again after %0d channels", timestamp, restart_after);
      end
      if (pause_request && feeding && offset == pause_at) begin
        pause_request = 1'b0;
        pause_done = 1'b1;
        pause_left = pause_slots;
        $display("  feed held for %0d slots after chunk offset %0d", pause_slots, pause_at);
      end
      if (offset == 0) begin
        if (stop_request) begin
          feeding = 1'b0;
          stop_request = 1'b0;
        end
        if (clear_request) begin
          for (int s = 0; s < NumStreams; s++) begin
            model.expected[s].delete();
            model.is_open[s] = 1'b0;
            missing[s] = 0;
            drops[s] = 0;
            packets_seen[s] = 0;
          end
          clear_request = 1'b0;
        end
        for (int s = 0; s < NumStreams; s++) begin
          flags_a[s] = frame_flags_t'($urandom_range(31, 0) & $urandom_range(31, 0));
          flags_b[s] = frame_flags_t'($urandom_range(31, 0) & $urandom_range(31, 0));
        end
      end
      if (feeding && offset % 8 != 7) begin
        position = 7 * int'(offset / 8) + int'(offset % 8);

        // Start the broken chunks
        if (break_pending && position == 0) begin
          break_pending = 1'b0;
          break_done = 1'b1;
          break_left = break_slots;
        end
        if (refirst_pending && position == 0) begin
          refirst_pending = 1'b0;
          refirst_active  = 1'b1;
        end
        for (int s = 0; s < NumStreams; s++) begin
          chan_t channel;
          bit    second;
          if (!enable[s]) begin
            continue;
          end
          if (break_left > 0 && s != NumStreams - 1) begin
            continue;
          end
          if (cut_pending && s == cut_stream && position > cut_after) begin
            if (position == ChunkChannels - 1) begin
              cut_pending = 1'b0;
              cut_done = 1'b1;
            end
            continue;
          end
          second = log2n[s] == 8 && position >= ChunkChannels / 2;
          channel = '0;
          channel.chunk_index = index_t'(timestamp % 8192);
          channel.log2n = log2n_t'(log2n[s]);
          channel.fmt = fmt[s];
          channel.epoch = 16'(epoch[s]);
          channel.chunk_first = position == 0;
          channel.chunk_last = position == ChunkChannels - 1;
          if (break_left > 0) begin
            channel.chunk_first = 1'b1;
          end
          if (refirst_active && position == refirst_position) begin
            channel.chunk_first = 1'b1;
          end
          if (log2n[s] == 8) begin
            channel.channel = 13'(position % (ChunkChannels / 2));
          end else begin
            channel.channel = 13'((timestamp % (longint'(1) << log2n[s])) / 512 * 448 + position);
          end
          channel.flags = second ? flags_b[s] : flags_a[s];
          channel.saturated = 1'($urandom_range(1, 0));
          channel.c8 = cplx8_t'($urandom);
          channel.c4 = cplx4_t'($urandom);
          chan_valid[s] <= 1'b1;
          chan[s] <= channel;
          if (position == 0) begin
            model.start(s, timestamp, fmt[s], log2n[s], epoch[s], node_id);
            log_offer(RegionAntenna, s, timestamp,
                      (fmt[s] == FmtC8 ? AntennaBeatsC8 : AntennaBeatsC4) + 1);
          end
          model.add(s, position, channel);
          if (cut_pending && s == cut_stream && position == cut_after) begin
            model.forget(s);
          end
          if (break_left > 0) begin
            model.forget(s);
          end

          // A first channel inside the chunk makes both of its parts void
          if (refirst_active && position == refirst_position) begin
            model.forget(s);
          end
        end

        if (refirst_active && position == refirst_position) begin
          refirst_active = 1'b0;
          refirst_done   = 1'b1;
          $display("  first channel again at position %0d of the chunk at %h", position, timestamp);
        end

        if (break_left > 0) begin
          break_left--;
        end
      end
    end
  end

  // Select the channel feed
  always_comb begin
    chan_valid_port = piece_active ? piece_valid : chan_valid;
    chan_port = piece_active ? piece_chan : chan;
  end

  // Feed the planned pieces, from the first slot of a chunk on, in seven of
  // every eight slots
  always @(posedge clk) begin
    piece_valid <= '0;
    if (piece_request && time_base.slot &&
        (longint'(time_base.count) - FeedLatency) % ChunkSamples == 0) begin
      piece_request = 1'b0;
      piece_running = 1'b1;
      piece_tick = 0;
      piece_slot = 0;
      piece_stamp = longint'(time_base.count) - FeedLatency;
      for (int s = 0; s < NumStreams; s++) begin
        piece_sent[s] = 0;
        piece_held[s] = 0;
      end
    end
    if (piece_running && time_base.slot) begin
      if (piece_tick % 8 != 7) begin
        bit busy;
        busy = 1'b0;
        for (int s = 0; s < NumStreams; s++) begin
          piece_t piece;
          chan_t  channel;
          int     position;
          bit     whole;
          if (piece_plan[s].size() == 0) begin
            continue;
          end
          busy = 1'b1;
          piece = piece_plan[s][0];
          if (piece_sent[s] == 0 && piece_slot < piece.start) begin
            continue;
          end
          if (piece_held[s] > 0) begin
            piece_held[s]--;
            continue;
          end
          position = piece_sent[s];
          whole = piece.channels == ChunkChannels;
          channel = '0;
          channel.chunk_index = index_t'(piece_stamp % 8192);
          channel.log2n = log2n_t'(log2n[s]);
          channel.fmt = fmt[s];
          channel.epoch = 16'(epoch[s]);
          channel.chunk_first = position == 0;
          channel.chunk_last = whole && position == ChunkChannels - 1;
          channel.channel = 13'((piece_stamp % (longint'(1) << log2n[s])) / 512 * 448 + position);
          channel.flags = frame_flags_t'($urandom_range(31, 0) & $urandom_range(31, 0));
          channel.saturated = 1'($urandom_range(1, 0));
          channel.c8 = cplx8_t'($urandom);
          channel.c4 = cplx4_t'($urandom);
          piece_valid[s] <= 1'b1;
          piece_chan[s] <= channel;
          if (whole && position == 0) begin
            model.start(s, piece_stamp, fmt[s], log2n[s], epoch[s], node_id);
            log_offer(RegionAntenna, s, piece_stamp,
                      (fmt[s] == FmtC8 ? AntennaBeatsC8 : AntennaBeatsC4) + 1);
          end
          if (whole) begin
            model.add(s, position, channel);
          end
          if (channel.chunk_last) begin
            piece_last_cycle[s] = cycle + 1;
          end
          piece_sent[s]++;
          if (piece_sent[s] == piece.hold_at) begin
            piece_held[s] = piece.hold_slots;
          end
          if (piece_sent[s] == piece.channels) begin
            void'(piece_plan[s].pop_front());
            piece_sent[s] = 0;
          end
        end
        piece_slot++;
        if (!busy) begin
          piece_running = 1'b0;
        end
      end
      piece_tick++;
    end
  end

  // TREADY patterns besides the random share of ready_percent
  typedef enum int {
    ReadyRandom,
    ReadySingleLow,
    ReadyEveryNth,
    ReadyLowAtLast,
    ReadyLowAtFirst,
    ReadyLowAtBoth,
    ReadyRuns
  } ready_pattern_e;

  ready_pattern_e ready_pattern = ReadyRandom;
  int             ready_period = 2;
  int             ready_hold_max = 4;
  int             ready_run_max = 8;
  bit             pattern_in_packet;
  int             pattern_left;
  bit             pattern_boundary;
  int             pattern_hold;
  bit             pattern_low;
  int             pattern_run;
  int             boundary_stalls;

  // Follow the packet on the output, so that the next beat is known to be a header or a last beat
  function automatic void follow_beat();
    if (!rst_n) begin
      pattern_in_packet = 1'b0;
      return;
    end
    if (!(tvalid && tready)) begin
      return;
    end
    pattern_boundary = 1'b0;
    if (!pattern_in_packet) begin
      out_hdr_t header;
      header = out_hdr_t'(tdata);
      pattern_left = int'(header.payload_beats);
      pattern_in_packet = pattern_left != 0;
    end else begin
      pattern_left--;
      pattern_in_packet = pattern_left != 0;
    end
  endfunction

  // Hold the boundary beat for 1 to ready_hold_max cycles in which it is valid
  function automatic bit boundary_ready(bit boundary);
    if (!boundary) begin
      pattern_boundary = 1'b0;
      return $urandom_range(99, 0) < ready_percent;
    end
    if (!pattern_boundary) begin
      pattern_boundary = 1'b1;
      pattern_hold = $urandom_range(ready_hold_max, 1);
    end
    if (tvalid && !tready && pattern_hold > 0) begin
      pattern_hold--;
      boundary_stalls += int'(pattern_hold == 0);
    end
    return pattern_hold == 0;
  endfunction

  // Drive TREADY
  always @(posedge clk) begin
    bit next_first;
    bit next_last;
    follow_beat();
    next_first = !pattern_in_packet;
    next_last  = pattern_in_packet && pattern_left == 1;
    if (ready_hold_low) begin
      tready <= 1'b0;
    end else begin
      case (ready_pattern)
        ReadySingleLow: begin
          pattern_low = !pattern_low && $urandom_range(99, 0) >= ready_percent;
          tready <= !pattern_low;
        end
        ReadyEveryNth: tready <= (cycle + 1) % ready_period == 0;
        ReadyLowAtLast: tready <= boundary_ready(next_last);
        ReadyLowAtFirst: tready <= boundary_ready(next_first);
        ReadyLowAtBoth: tready <= boundary_ready(next_first || next_last);
        ReadyRuns: begin
          if (pattern_run == 0) begin
            pattern_low = !pattern_low;
            pattern_run = $urandom_range(ready_run_max, 1);
          end
          pattern_run--;
          tready <= !pattern_low;
        end
        default: tready <= $urandom_range(99, 0) < ready_percent;
      endcase
    end
  end

  // Beam packets of the two tail engines, one timestamp per packet
  packet_t beam_expected[NumLinks][$];
  int beam_missing[NumLinks];
  int beam_drops[NumLinks];
  int beam_seen;
  int beam_made;
  longint beam_stamp;
  bit beam_in_order;
  bit beam_clear_ram_flag;
  int antenna_headers;

  // Sums next to the limits of 8+8 (shift 10) and 4+4 (shift 14)
  logic signed [17:0] edge_sums[10] = '{
      18'sd131071,
      -18'sd131072,
      18'sd130560,
      18'sd130559,
      -18'sd130560,
      -18'sd130561,
      18'sd122880,
      18'sd122879,
      -18'sd122880,
      -18'sd122881
  };

  // Round half up and saturate a partial sum to width bits
  function automatic logic [7:0] beam_requant(logic signed [17:0] value, int shift, int width);
    longint rounded;
    longint limit;
    rounded = (longint'(value) + (longint'(1) << (shift - 1))) >>> shift;
    limit   = (longint'(1) << (width - 1)) - 1;
    if (rounded > limit) rounded = limit;
    if (rounded < -limit) rounded = -limit;
    return 8'(rounded);
  endfunction

  // Send one unit on a tail input and queue the packet it must become. Row
  // lost_row arrives as a zero row with the lost mark, as after a staging
  // buffer error at the tail.
  task automatic beam_packet(int engine, bit skip, out_fmt_e beam_fmt, int gap_percent,
                             int rows = ChunkRows, int lost_row = -1);
    ring_hdr_t         header;
    packet_t           packet;
    logic      [511:0] flit;
    int                beats;
    beats = beam_fmt == FmtC8 ? AntennaBeatsC8 : AntennaBeatsC4;
    header = ring_hdr_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    header.kind = skip ? 8'd1 : 8'd0;
    header.timestamp = count_t'(beam_stamp + 512 * engine);
    beam_stamp += 1024;
    if (skip) begin
      header.contributors = '0;
      header.flags = header.flags | 8'h80;
    end else begin
      header.flags = header.flags & 8'h7f;
    end
    if (beam_clear_ram_flag) begin
      header.flags[RingFlagRamError] = 1'b0;
    end
    packet.header = '0;
    packet.header.kind = PktBeam;
    packet.header.format = beam_fmt == FmtC8 ? 4'd0 : 4'd1;
    packet.header.stream = header.stream;
    packet.header.beam = header.beam;
    packet.header.log2n = header.log2n;
    packet.header.timestamp = header.timestamp;
    packet.header.epoch = header.beam_epoch;
    packet.header.node = node_id;
    packet.header.chunk = header.chunk;
    packet.header.flags = header.flags;
    packet.header.contributors = header.contributors;
    packet.header.reserved[15:0] = header.stream_epoch;
    if (!skip && lost_row >= 0 && lost_row < rows) begin
      packet.header.flags[RingFlagRamError] = 1'b1;
    end

    // Expect a skip unit as its header alone
    if (skip) begin
      beats = 0;
    end
    packet.header.payload_beats = 8'(beats);
    for (int beat = 0; beat < beats; beat++) begin
      packet.payload.push_back('0);
    end
    @(posedge clk);
    tail_drive[engine] <= '{valid: 1'b1, sop: 1'b1, fmt: beam_fmt, data: 512'(header)};
    log_offer(engine == 0 ? RegionBank0 : RegionBank1, engine, longint'(header.timestamp),
              beats + 1);
    if (!skip) begin
      for (int row = 0; row < rows; row++) begin
        flit = '0;
        for (int lane = 0; lane < BeamLanes; lane++) begin
          cplx18_t value;
          int      position;
          value = cplx18_t'({$urandom, $urandom});
          if ($urandom_range(7, 0) == 0) begin
            value.re = $urandom_range(1, 0) ? 18'sd131071 : -18'sd131071;
          end

          // Put sums at the rounding and saturation edges of both formats
          if ($urandom_range(7, 0) == 0) begin
            value.im = edge_sums[$urandom_range(9, 0)];
          end
          if (row == lost_row) begin
            continue;
          end
          flit[36*lane+:36] = value;
          position = RowChannels * row + lane;
          if (beam_fmt == FmtC8) begin
            packet.payload[position/32][16*(position%32)+:16] = {
              beam_requant(value.im, BeamOutShift8, 8), beam_requant(value.re, BeamOutShift8, 8)
            };
          end else begin
            packet.payload[position/64][8*(position%64)+:8] = {
              4'(beam_requant(value.im, BeamOutShift4, 4)),
              4'(beam_requant(value.re, BeamOutShift4, 4))
            };
          end
        end
        if (row == lost_row) begin
          flit[TailRowLostBit] = 1'b1;
        end
        while ($urandom_range(
            99, 0
        ) < gap_percent) begin
          @(posedge clk);
          tail_drive[engine] <= '{valid: 1'b0, sop: 1'b0, fmt: beam_fmt, data: flit};
        end
        @(posedge clk);
        tail_drive[engine] <= '{valid: 1'b1, sop: 1'b0, fmt: beam_fmt, data: flit};
      end
    end
    beam_expected[engine].push_back(packet);
    beam_made++;
  endtask

  task automatic beam_idle(int engine, int cycles);
    @(posedge clk);
    tail_drive[engine] <= '0;
    repeat (cycles) @(posedge clk);
  endtask

  // A stream of units on one engine, a share of them skip units
  task automatic beam_run(int engine, int packets, int skip_percent, int gap_percent, int idle_max);
    for (int packet = 0; packet < packets; packet++) begin
      beam_packet(engine, $urandom_range(99, 0) < skip_percent, out_fmt_e'($urandom_range(3, 0
                  ) == 0), gap_percent);
      if (idle_max > 0 && $urandom_range(1, 0) == 0) begin
        beam_idle(engine, $urandom_range(idle_max, 1));
      end
    end
    beam_idle(engine, 1);
  endtask

  // Spectrometer dumps, one stream of words per stream
  packet_t spec_expected[NumStreams] [$];
  int      spec_missing [NumStreams];
  int      spec_drops   [NumStreams];
  int      spec_seen;
  int      spec_made;
  longint  spec_drop_cycles[NumStreams] [$];
  longint  spec_stamp;

  // Send dump packets of one stream at up to one word per two cycles
  task automatic spec_packets(int stream, int spec_log2n, int packets, int gap_percent);
    int words;
    words = spec_log2n == 8 ? ChunkChannels / 2 : ChunkChannels;
    for (int j = 0; j < packets; j++) begin
      spec_hdr_t fields;
      packet_t   packet;
      bit        marked;
      fields = spec_hdr_t'({$urandom, $urandom, $urandom, $urandom});
      fields.timestamp = count_t'(spec_stamp + 8192 * stream);
      spec_stamp += 32768;
      fields.log2n = log2n_t'(spec_log2n);
      fields.chunk = 4'(j);
      fields.flags = fields.flags & 8'h3f;
      packet.header = '0;
      packet.header.kind = PktSpectrum;
      packet.header.stream = 8'(stream);
      packet.header.log2n = 8'(spec_log2n);
      packet.header.timestamp = fields.timestamp;
      packet.header.epoch = fields.epoch;
      packet.header.node = node_id;
      packet.header.chunk = 8'(j);
      packet.header.payload_beats = 8'(words / SpecWordsPerBeat);
      packet.header.frames = 32'(fields.frames);
      packet.header.reserved[31:16] = fields.left_out;
      for (int beat = 0; beat < words / SpecWordsPerBeat; beat++) begin
        packet.payload.push_back('0);
      end
      marked = 1'b0;
      for (int k = 0; k < words; k++) begin
        spec_out_t value;
        value.chunk_first = k == 0;
        value.chunk_last = k == words - 1;
        value.header = fields;
        value.word = spec_word_t'({$urandom, $urandom});
        value.word.incomplete = $urandom_range(199, 0) == 0;
        marked |= value.word.incomplete;
        packet.payload[k/8][64*(k%8)+:64] = 64'(value.word);
        @(posedge clk);
        spec_valid_drive[stream] <= 1'b1;
        spec_drive[stream] <= value;
        if (k == 0) begin
          log_offer(RegionDump, stream, longint'(fields.timestamp), words / SpecWordsPerBeat + 1);
        end
        @(posedge clk);
        spec_valid_drive[stream] <= 1'b0;
        while ($urandom_range(
            99, 0
        ) < gap_percent) begin
          @(posedge clk);
        end
      end
      packet.header.flags = fields.flags | (8'(marked) << SpecFlagRamError);
      spec_expected[stream].push_back(packet);
      spec_made++;
    end
  endtask

  int dumps_running;

  // Send a dump packet cut after its first word, then a whole one
  task automatic spec_cut_then_whole(int stream, int spec_log2n);
    spec_out_t value;
    value = '0;
    value.chunk_first = 1'b1;
    value.header.log2n = log2n_t'(spec_log2n);
    value.word = spec_word_t'({$urandom, $urandom});
    @(posedge clk);
    spec_valid_drive[stream] <= 1'b1;
    spec_drive[stream] <= value;
    @(posedge clk);
    spec_valid_drive[stream] <= 1'b0;
    spec_packets(stream, spec_log2n, 1, 0);
  endtask

  task automatic check_spec_packet(packet_t packet);
    int      stream;
    bit      found;
    packet_t want;
    stream = int'(packet.header.stream);
    spec_seen++;
    found = 1'b0;
    while (stream < NumStreams && spec_expected[stream].size() > 0 && !found) begin
      want = spec_expected[stream].pop_front();
      if (want.header.timestamp == packet.header.timestamp &&
          want.header.chunk == packet.header.chunk) begin
        found = 1'b1;
      end else begin
        spec_missing[stream]++;
      end
    end
    if (!found) begin
      $display("  stream %0d: unexpected dump packet at %h", stream, packet.header.timestamp);
      case_errors++;
      return;
    end
    mark_received(RegionDump, stream, longint'(packet.header.timestamp));
    if (packet.header !== want.header) begin
      if (case_errors < 5) begin
        $display("  stream %0d dump header %h, want %h", stream, packet.header, want.header);
      end
      case_errors++;
    end
    if (packet.payload.size() != want.payload.size()) begin
      $display("  stream %0d: %0d dump beats, want %0d", stream, packet.payload.size(),
               want.payload.size());
      case_errors++;
    end else begin
      for (int beat = 0; beat < want.payload.size(); beat++) begin
        if (packet.payload[beat] !== want.payload[beat]) begin
          if (case_errors < 5) begin
            $display("  stream %0d dump beat %0d differs", stream, beat);
          end
          case_errors++;
        end
      end
    end
  endtask

  task automatic check_beam_packet(packet_t packet);
    int      engine;
    bit      found;
    packet_t want;
    engine = int'(packet.header.timestamp[9]);
    beam_seen++;
    found = 1'b0;
    while (beam_expected[engine].size() > 0 && !found) begin
      want = beam_expected[engine].pop_front();
      if (want.header.timestamp == packet.header.timestamp) begin
        found = 1'b1;
      end else begin
        beam_missing[engine]++;
        if (beam_in_order) begin
          $display("  engine %0d: beam packet at %h skipped, %h came next", engine,
                   want.header.timestamp, packet.header.timestamp);
          case_errors++;
        end
      end
    end
    if (!found) begin
      $display("  engine %0d: unexpected beam packet at %h", engine, packet.header.timestamp);
      case_errors++;
      return;
    end
    mark_received(engine == 0 ? RegionBank0 : RegionBank1, engine,
                  longint'(packet.header.timestamp));
    if (packet.header !== want.header) begin
      if (case_errors < 5) begin
        $display("  engine %0d beam header %h, want %h", engine, packet.header, want.header);
      end
      case_errors++;
    end
    if (packet.payload.size() != want.payload.size()) begin
      $display("  engine %0d: %0d beam payload beats, want %0d", engine, packet.payload.size(),
               want.payload.size());
      case_errors++;
    end else begin
      for (int beat = 0; beat < want.payload.size(); beat++) begin
        if (packet.payload[beat] !== want.payload[beat]) begin
          if (case_errors < 5) begin
            $display("  engine %0d beam payload beat %0d differs", engine, beat);
          end
          case_errors++;
        end
      end
    end
  endtask

  // Collect packets and match them with the model
  task automatic check_packet(packet_t packet);
    int      stream;
    bit      found;
    packet_t want;
    if (packet.header.kind == PktBeam) begin
      check_beam_packet(packet);
      return;
    end
    if (packet.header.kind == PktSpectrum) begin
      check_spec_packet(packet);
      return;
    end
    stream = int'(packet.header.stream);
    if (stream >= NumStreams || packet.header.kind != PktAntenna) begin
      $display("  packet with stream %0d kind %0d", stream, packet.header.kind);
      case_errors++;
      return;
    end
    packets_seen[stream]++;
    found = 1'b0;
    while (model.expected[stream].size() > 0 && !found) begin
      want = model.expected[stream].pop_front();
      if (want.header.timestamp == packet.header.timestamp) begin
        found = 1'b1;
      end else begin
        missing[stream]++;
      end
    end
    if (!found) begin
      $display("  stream %0d: unexpected packet at %h", stream, packet.header.timestamp);
      case_errors++;
      return;
    end
    mark_received(RegionAntenna, stream, longint'(packet.header.timestamp));
    if (packet.header !== want.header) begin
      if (case_errors < 5) begin
        $display("  stream %0d header %h, want %h", stream, packet.header, want.header);
      end
      case_errors++;
    end
    if (packet.payload.size() != want.payload.size()) begin
      $display("  stream %0d: %0d payload beats, want %0d", stream, packet.payload.size(),
               want.payload.size());
      case_errors++;
    end else begin
      for (int beat = 0; beat < want.payload.size(); beat++) begin
        if (packet.payload[beat] !== want.payload[beat]) begin
          if (case_errors < 5) begin
            $display("  stream %0d payload beat %0d differs", stream, beat);
          end
          case_errors++;
        end
      end
    end
  endtask

  // Time from stream 0's last channel to its header on the output
  always @(posedge clk) begin
    cycle++;
    if (chan_valid[0] && chan[0].chunk_last) begin
      last_channel_cycle = cycle;
    end
    if (rst_n && tvalid && tready && !in_packet && tdata[15:8] == 8'd0 && last_channel_cycle > 0)
        begin
      latency_min = cycle - last_channel_cycle < latency_min ? cycle - last_channel_cycle :
          latency_min;
      latency_max = cycle - last_channel_cycle > latency_max ? cycle - last_channel_cycle :
          latency_max;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_packet = 1'b0;
      last_stalled = 1'b0;
      if (tvalid) begin
        $display("  TVALID high in reset");
        case_errors++;
      end
    end else begin
      if (last_stalled && (!tvalid || {tlast, tdata} !== last_beat)) begin
        $display("  beat changed or withdrawn while stalled");
        case_errors++;
      end
      last_stalled = tvalid && !tready;
      last_beat = {tlast, tdata};
      if (tvalid && tready && raw_output) begin
        raw_beats++;
        raw_packets += int'(tlast);
      end else if (tvalid && tready) begin
        if (!in_packet) begin
          received.header = out_hdr_t'(tdata);
          out_region = received.header.kind == PktSpectrum ? RegionDump :
              received.header.kind != PktBeam ? RegionAntenna :
              received.header.timestamp[9] ? RegionBank1 : RegionBank0;
          antenna_headers += int'(received.header.kind == PktAntenna);
          received.payload.delete();
          beats_left = int'(received.header.payload_beats);
          in_packet  = 1'b1;
          if (tlast != (beats_left == 0)) begin
            $display("  TLAST wrong on a header");
            case_errors++;
          end
        end else begin
          received.payload.push_back(tdata);
          beats_left--;
          if (tlast != (beats_left == 0)) begin
            $display("  TLAST wrong on payload beat %0d", received.payload.size());
            case_errors++;
          end
        end
        departures.push_back('{cycle: cycle, region: out_region,
                             first: received.payload.size() == 0, last: tlast});
        if (tlast) begin
          in_packet = 1'b0;
          check_packet(received);
        end
      end
      for (int s = 0; s < NumStreams; s++) begin
        drops[s] += int'(drop[s]);
      end
      for (int engine = 0; engine < NumLinks; engine++) begin
        beam_drops[engine] += int'(beam_drop[engine]);
      end
      for (int s = 0; s < NumStreams; s++) begin
        spec_drops[s] += int'(spec_drop[s]);
        if (spec_drop[s]) begin
          spec_drop_cycles[s].push_back(cycle);
        end
      end
      sec_events += int'(ecc.sec);
      if (ecc.sec || ecc.ded) begin
        ecc_seen.push_back('{ded: ecc.ded, source: int'(ecc.source), addr: int'(ecc.addr)});
      end
    end
  end

  // Count the cycles in which a backlog of rate_expected beats leaves, from
  // its first beat to its last
  bit     rate_watch;
  int     rate_expected;
  int     rate_beats;
  int     rate_valid_low;
  int     rate_ready_low;
  longint rate_first;
  longint rate_last;

  always @(posedge clk) begin
    if (rst_n && rate_watch) begin
      if (tvalid && tready) begin
        if (rate_beats == 0) begin
          rate_first = cycle;
        end
        rate_beats++;
        rate_last = cycle;
        if (rate_beats == rate_expected) begin
          rate_watch = 1'b0;
        end
      end else if (rate_beats > 0) begin
        rate_valid_low += int'(!tvalid);
        rate_ready_low += int'(!tready);
      end
    end
  end

  // Cases listed in the known failures file given by +known=, whose failure
  // does not fail the run
  bit known_cases[string];
  int known_failed;

  task automatic load_known();
    string path;
    string line;
    string name;
    int    fd;
    if (!$value$plusargs("known=%s", path)) return;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    while ($fgets(line, fd) != 0) begin
      if (line.len() == 0 || line[0] == "#" || $sscanf(line, "%s", name) != 1) continue;
      known_cases[name] = 1'b1;
    end
    $fclose(fd);
  endtask

  task automatic begin_case(string name);
    $display("case %s", name);
    case_errors = 0;
    sec_events  = 0;
    for (int s = 0; s < NumStreams; s++) begin
      drops[s] = 0;
      missing[s] = 0;
      packets_seen[s] = 0;
      model.made[s] = 0;
      model.expected[s].delete();
      model.is_open[s] = 1'b0;
    end
    for (int engine = 0; engine < NumLinks; engine++) begin
      beam_expected[engine].delete();
      beam_missing[engine] = 0;
      beam_drops[engine]   = 0;
    end
    beam_seen = 0;
    beam_made = 0;
    beam_in_order = 1'b0;
    beam_clear_ram_flag = 1'b0;
    for (int s = 0; s < NumStreams; s++) begin
      spec_expected[s].delete();
      spec_missing[s] = 0;
      spec_drops[s]   = 0;
      spec_drop_cycles[s].delete();
    end
    spec_seen = 0;
    spec_made = 0;
    for (int region = 0; region < NumRegions; region++) begin
      offers[region].delete();
      last_received[region] = -1;
    end
    departures.delete();
    ecc_seen.delete();
  endtask

  // Feed whole chunks, then drain the output
  task automatic run_chunks(int chunks);
    wait (!feeding);
    @(posedge clk);
    feeding = 1'b1;
    repeat (chunks * ChunkPeriodCycles) @(posedge clk);
    stop_request = 1'b1;
    wait (!feeding);
  endtask

  task automatic drain();
    ready_hold_low = 1'b0;
    ready_percent  = 100;
    repeat (2000) @(posedge clk);
  endtask

  task automatic end_case(string name, bit expect_no_drops, bit extra_ok = 1'b1);
    int total_drops;
    int total_seen;
    int total_made;
    total_drops = 0;
    total_seen  = 0;
    total_made  = 0;
    for (int s = 0; s < NumStreams; s++) begin
      missing[s] += model.expected[s].size();
      if (missing[s] != drops[s]) begin
        $display("  stream %0d: %0d packets missing, %0d drops counted", s, missing[s], drops[s]);
        case_errors++;
      end
      total_drops += drops[s];
      total_seen += packets_seen[s];
      total_made += model.made[s];
    end
    for (int engine = 0; engine < NumLinks; engine++) begin
      beam_missing[engine] += beam_expected[engine].size();
      if (beam_missing[engine] != beam_drops[engine]) begin
        $display("  engine %0d: %0d beam packets missing, %0d drops counted", engine,
                 beam_missing[engine], beam_drops[engine]);
        case_errors++;
      end
      total_drops += beam_drops[engine];
    end
    for (int s = 0; s < NumStreams; s++) begin
      spec_missing[s] += spec_expected[s].size();
      if (spec_missing[s] != spec_drops[s]) begin
        $display("  stream %0d: %0d dump packets missing, %0d drops counted", s, spec_missing[s],
                 spec_drops[s]);
        case_errors++;
      end
      total_drops += spec_drops[s];
    end
    if (spec_made > 0) begin
      $display("  %0d dump packets made, %0d received", spec_made, spec_seen);
    end
    if (beam_made > 0) begin
      $display("  %0d beam packets made, %0d received, %0d and %0d dropped", beam_made, beam_seen,
               beam_drops[0], beam_drops[1]);
    end
    if (in_packet) begin
      $display("  output ends inside a packet");
      case_errors++;
    end
    if (expect_no_drops && total_drops != 0) begin
      $display("  drops where none are allowed");
      case_errors++;
    end
    if (!extra_ok) begin
      case_errors++;
    end
    $display("  %0d packets made, %0d received, %0d dropped", total_made, total_seen, total_drops);
    if (case_errors == 0 && total_seen + beam_seen + spec_seen > 0) begin
      $display("TEST packetizer_%s PASS", name);
    end else if (known_cases.exists({"packetizer_", name})) begin
      $display("packetizer_%s is a known failure", name);
      $display("TEST packetizer_%s FAIL", name);
      known_failed++;
    end else begin
      $display("TEST packetizer_%s FAIL", name);
      errors++;
    end
  endtask


  function automatic int total(int values[NumStreams]);
    int sum;
    sum = 0;
    foreach (values[i]) sum += values[i];
    return sum;
  endfunction

  function automatic string region_name(int region);
    case (region)
      RegionAntenna: return "antenna RAM";
      RegionBank0: return "engine 0 bank";
      RegionBank1: return "engine 1 bank";
      default: return "dump RAM";
    endcase
  endfunction

  // Note a packet in the order of its region's reservations
  function automatic void log_offer(int region, int stream, longint stamp, int beats);
    offers[region].push_back('{cycle: cycle, stream: stream, stamp: stamp, beats: beats,
                             phase: offer_phase[region], received: 1'b0});
  endfunction

  // Mark a packet as left and check that its region releases packets in the
  // order of their reservations. Dump first words of several streams in one
  // cycle have no stated order, so dumps are compared by cycle with that slack.
  function automatic void mark_received(int region, int stream, longint stamp);
    int index;
    index = -1;
    foreach (offers[region][i]) begin
      if (index < 0 && !offers[region][i].received && offers[region][i].stream == stream &&
          offers[region][i].stamp == stamp) begin
        index = i;
      end
    end
    if (index < 0) begin
      return;
    end
    offers[region][index].received = 1'b1;
    if (last_received[region] >= 0) begin
      offer_t previous;
      previous = offers[region][last_received[region]];
      if (region == RegionDump ? offers[region][index].cycle + NumStreams < previous.cycle :
                                 index < last_received[region]) begin
        $display("  %s: packet of stream %0d at %h left after a later reservation", region_name(
                 region), stream, stamp);
        case_errors++;
      end
    end
    if (index > last_received[region]) begin
      last_received[region] = index;
    end
  endfunction

  // A packet may be dropped only if, when it was offered, its region had too
  // little space or a full order queue. What has left the output is surely
  // free, which bounds the space in use from above, taken two cycles early to
  // allow for the sampling order. Beats read from the RAM but not yet sent are
  // among the next few beats on the output, and so are the reads until the
  // reservation a few cycles after the offer, which bounds it from below. A
  // drop between the two bounds cannot be decided at the ports and is counted
  // apart.
  localparam int ReadWindow = 16;

  int undecided_drops;

  function automatic int check_drop_rules();
    int illegal;
    illegal = 0;
    undecided_drops = 0;
    for (int region = 0; region < NumRegions; region++) begin
      int     capacity;
      int     queue_limit;
      longint accepted_beats;
      int     accepted_packets;
      capacity = region == RegionAntenna ? OutFifoBeats : region == RegionDump ? DumpBeats :
          BankBeats;
      queue_limit = region == RegionAntenna || region == RegionDump ? 2 * NumStreams : BurstPackets;
      accepted_beats = 0;
      accepted_packets = 0;
      foreach (offers[region][i]) begin
        offer_t offer;
        int     beats_sent;
        int     packets_sent;
        int     packets_started;
        int     beats_soon;
        int     packets_soon;
        int     window;
        longint in_use_high;
        longint in_use_low;
        int     waiting_high;
        int     waiting_low;
        offer = offers[region][i];
        if (offer.received) begin
          accepted_beats += offer.beats;
          accepted_packets++;
          continue;
        end

        // Count what left this region by the offer and in the window after it
        beats_sent = 0;
        packets_sent = 0;
        packets_started = 0;
        beats_soon = 0;
        packets_soon = 0;
        window = 0;
        foreach (departures[j]) begin
          if (departures[j].cycle <= offer.cycle - 2) begin
            if (departures[j].region == region) begin
              beats_sent++;
              packets_sent += int'(departures[j].last);
              packets_started += int'(departures[j].first);
            end
          end else if (window < ReadWindow) begin
            window++;
            if (departures[j].region == region) begin
              beats_soon++;
              packets_soon += int'(departures[j].first);
            end
          end
        end
        in_use_high  = accepted_beats - beats_sent;
        in_use_low   = in_use_high - beats_soon;
        waiting_high = accepted_packets - packets_sent;
        waiting_low  = accepted_packets - packets_started - packets_soon;
        if ($test$plusargs("list_drops")) begin
          $display("  %s: step %0d packet of %0d beats dropped", region_name(region), offer.phase,
                   offer.beats);
          $display("    %0d to %0d beats and %0d to %0d packets in use", in_use_low, in_use_high,
                   waiting_low, waiting_high);
        end
        if (in_use_high + offer.beats <= capacity && waiting_high < queue_limit) begin
          illegal++;
          if (illegal <= 8) begin
            $display("  %s: packet of stream %0d at %h dropped with at most %0d of %0d beats",
                     region_name(region), offer.stream, offer.stamp, in_use_high, capacity);
            $display("    and %0d of %0d packets in use, %0d beats needed", waiting_high,
                     queue_limit, offer.beats);
          end
        end else if (in_use_low + offer.beats <= capacity && waiting_low < queue_limit) begin
          undecided_drops++;
        end
      end
    end
    return illegal;
  endfunction

  // Check the drops of a case against the drop rules and report the result
  function automatic bit drops_allowed();
    int illegal;
    illegal = check_drop_rules();
    $display("  %0d drops outside the drop rules, %0d too close to a limit to decide", illegal,
             undecided_drops);
    return illegal == 0;
  endfunction

  task automatic set_streams(out_fmt_e f0, out_fmt_e f1, out_fmt_e f2, out_fmt_e f3, int n0, int n1,
                             int n2, int n3);
    out_fmt_e formats[4];
    int       lengths[4];
    formats = '{f0, f1, f2, f3};
    lengths = '{n0, n1, n2, n3};

    // Keep the first streams of a smaller build, at most its own length
    for (int s = 0; s < NumStreams; s++) begin
      fmt[s] = formats[s%4];
      log2n[s] = lengths[s%4] < MaxLog2N ? lengths[s%4] : MaxLog2N;
      enable[s] = 1'b1;
      epoch[s] = $urandom_range(65535, 0);
    end
  endtask

  // Test cases
  task automatic case_plain();
    begin_case("plain");
    set_streams(FmtC8, FmtC8, FmtC8, FmtC8, 13, 12, 10, 9);
    ready_percent = 100;
    latency_min   = 1 << 30;
    latency_max   = 0;
    run_chunks(12);
    drain();
    $display("  stream 0 header %0d to %0d cycles after its last channel", latency_min,
             latency_max);
    end_case("plain", 1'b1);
  endtask

  task automatic case_formats();
    begin_case("formats");
    set_streams(FmtC4, FmtC8, FmtC4, FmtC8, 8, 8, 11, 13);
    ready_percent = 100;
    run_chunks(10);
    drain();
    end_case("formats", 1'b1);
  endtask

  task automatic case_random_ready();
    begin_case("random_ready");
    set_streams(FmtC8, FmtC4, FmtC8, FmtC8, 13, 9, 8, 11);
    ready_percent = 30;
    run_chunks(16);
    drain();
    end_case("random_ready", 1'b1);
  endtask

  // TREADY low for the stated period at spread phases, four streams in 8+8
  task automatic case_absorb();
    int low_cycles;
    begin_case("absorb");
    set_streams(FmtC8, FmtC8, FmtC8, FmtC8, 13, 13, 12, 10);
    low_cycles = 2560;
    void'($value$plusargs("absorb_cycles=%d", low_cycles));
    ready_percent = 100;
    fork
      run_chunks(72);
      begin
        for (int trial = 0; trial < 16; trial++) begin
          repeat (ChunkPeriodCycles + trial * ChunkPeriodCycles / 16) @(posedge clk);
          ready_hold_low = 1'b1;
          repeat (low_cycles) @(posedge clk);
          ready_hold_low = 1'b0;
        end
      end
    join
    drain();
    $display("  TREADY low for %0d cycles (%0.2f us) at 16 phases", low_cycles,
             real'(low_cycles) / 437.5);
    end_case("absorb", 1'b1);
  endtask

  task automatic case_long_stall();
    begin_case("long_stall");
    set_streams(FmtC8, FmtC8, FmtC4, FmtC8, 13, 10, 13, 8);
    ready_percent = 80;
    fork
      run_chunks(40);
      begin
        repeat (3) begin
          repeat ($urandom_range(3000, 500)) @(posedge clk);
          ready_hold_low = 1'b1;

          // Stretch the stall for fewer streams, so that the FIFO still overflows
          repeat ($urandom_range(12000, 6000) * 4 / NumStreams) @(posedge clk);
          ready_hold_low = 1'b0;
        end
      end
    join
    drain();
    end_case("long_stall", 1'b0, total(drops) > 0 && drops_allowed());
  endtask

  task automatic case_cut_chunk();
    begin_case("cut_chunk");
    set_streams(FmtC8, FmtC8, FmtC8, FmtC4, 13, 13, 13, 13);
    ready_percent = 100;
    cut_stream = NumStreams > 2 ? 2 : 1;
    cut_after = 200;
    cut_done = 1'b0;
    fork
      run_chunks(6);
      begin
        repeat (2 * ChunkPeriodCycles) @(posedge clk);
        cut_pending = 1'b1;
      end
    join
    drain();

    // The cut chunk never completes, so it is owed as one drop
    missing[cut_stream] += int'(cut_done);
    end_case("cut_chunk", 1'b0, cut_done && drops[cut_stream] == 1 && total(drops) == 1);
  endtask

  // Count packets that end while their stream's previous header still waits
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NumStreams; s++) begin
        if ((dut.u_region.close[s] || dut.u_region.abort[s]) && dut.u_region.closing_valid_q[s] &&
            !(dut.u_region.pick_valid_o && int'(dut.u_region.pick_stream) == s)) begin
          closed_over_count++;
        end
      end
    end
  end

  // Break the chunks that follow a whole one. The last stream sends a first
  // word in each of the first four slots while the others lose their first
  // channels, so that its own new packet is granted at once while its
  // previous header still waits behind the other streams' beats and headers.
  // Every first word opens at most one packet, and every packet of the broken
  // chunk must be void and counted. The chunks before and after must leave
  // exact.
  task automatic case_broken_burst();
    bit bounded;
    begin_case("broken_burst");
    set_streams(FmtC8, FmtC8, FmtC4, FmtC8, 13, 13, 13, 13);
    ready_percent = 100;
    break_slots = 4;
    break_done = 1'b0;
    closed_over_count = 0;
    fork
      run_chunks(6);
      begin
        repeat (2 * ChunkPeriodCycles) @(posedge clk);
        break_pending = 1'b1;
      end
    join
    drain();

    bounded = 1'b1;
    for (int s = 0; s < NumStreams; s++) begin
      if (s == NumStreams - 1 ? drops[s] < 1 || drops[s] > break_slots : drops[s] != 0) begin
        $display("  stream %0d: %0d drops for a chunk broken by %0d first words", s, drops[s],
                 break_slots);
        bounded = 1'b0;
      end
      missing[s] += drops[s];
    end
    $display("  %0d packets closed over a waiting header", closed_over_count);
    end_case("broken_burst", 1'b0, break_done && bounded && closed_over_count > 0);
  endtask

  // Chunks broken a few channels after their first channel, so that the
  // next first channel comes before, with or after the grant of the broken
  // packet's space. Every broken packet must be void and counted, and no
  // packet may hold channels of two chunks.
  task automatic case_early_first();
    int restarts;
    int refirsts;
    int dump_cuts;
    int positions [5] = '{1, 2, 1, 3, 2};
    begin_case("early_first");
    set_streams(FmtC8, FmtC4, FmtC8, FmtC8, 13, 12, 10, 8);
    ready_percent = 100;
    restarts = 0;
    refirsts = 0;
    dump_cuts = 0;
    fork
      run_chunks(36);
      begin
        // Send a chunk again from its first channel, the second copy whole
        foreach (positions[i]) begin
          repeat (2 * ChunkPeriodCycles) @(posedge clk);
          restart_after = positions[i];
          restart_done = 1'b0;
          restart_pending = 1'b1;
          wait (restart_done);
          restarts++;
        end

        // Mark a channel a few places into the chunk as a first channel
        foreach (positions[i]) begin
          repeat (2 * ChunkPeriodCycles) @(posedge clk);
          refirst_position = positions[i];
          refirst_done = 1'b0;
          refirst_pending = 1'b1;
          wait (refirst_done);
          refirsts++;
        end
      end
      begin
        // Cut every stream's dump after one word, all in the same cycle
        repeat (ChunkPeriodCycles) @(posedge clk);
        for (int round = 0; round < 2; round++) begin
          dumps_running = NumStreams;
          for (int s = 0; s < NumStreams; s++) begin
            fork
              automatic int stream = s;
              automatic int spec_log2n = round == 0 ? 13 : 8;
              begin
                spec_cut_then_whole(stream, spec_log2n);
                dumps_running--;
              end
            join_none
          end
          wait (dumps_running == 0);
          dump_cuts++;

          // Let the dump region drain, so that the next round finds room
          repeat (ChunkPeriodCycles) @(posedge clk);
        end
      end
    join
    drain();

    // Each restart leaves one void packet per stream, each marked first
    // channel two, and each cut dump one
    for (int s = 0; s < NumStreams; s++) begin
      missing[s] += restarts + 2 * refirsts;
      spec_missing[s] += dump_cuts;
    end
    $display("  %0d chunks sent again, %0d marked again, %0d dump rounds cut", restarts, refirsts,
             dump_cuts);
    end_case("early_first", 1'b0,
             restarts == 5 && refirsts == 5 && dump_cuts == 2 &&
             spec_seen == spec_made && spec_seen > 0);
  endtask

  // Count dump packets that end while their stream's previous header still waits
  int spec_closed_over_count;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NumStreams; s++) begin
        if (dut.g_spectrum.u_spectrum.u_region.closed_over[s]) begin
          spec_closed_over_count++;
        end
      end
    end
  end

  // Every stream ends a dump packet in the same cycle, and the last stream's
  // next packet is cut by a first word just after its space is granted,
  // while its previous header still waits behind the other streams' beats
  // and headers. The cut packet must be void and counted, and the waiting
  // header and the packet after the cut must leave exact.
  task automatic case_spectrum_close_waiting();
    int last_stream;
    begin_case("spectrum_close_waiting");
    set_streams(FmtC8, FmtC8, FmtC4, FmtC8, 13, 12, 11, 10);
    ready_percent = 100;
    last_stream = NumStreams - 1;
    spec_closed_over_count = 0;
    fork
      run_chunks(4);
      begin
        repeat (ChunkPeriodCycles) @(posedge clk);
        dumps_running = NumStreams;
        for (int s = 0; s < NumStreams; s++) begin
          fork
            automatic int stream = s;
            begin
              spec_packets(stream, 13, 1, 0);
              if (stream == last_stream) begin
                spec_cut_then_whole(stream, 13);
              end
              dumps_running--;
            end
          join_none
        end
        wait (dumps_running == 0);
      end
    join
    drain();

    spec_missing[last_stream] += 1;
    $display("  %0d dump packets closed over a waiting header", spec_closed_over_count);
    end_case("spectrum_close_waiting", 1'b0,
             spec_closed_over_count == 1 && spec_drops[last_stream] == 1 && total(spec_drops
             ) == 1 && spec_seen == spec_made);
  endtask

  task automatic case_single_bit();
    begin_case("single_bit");
    set_streams(FmtC8, FmtC4, FmtC8, FmtC4, 13, 12, 11, 10);
    ready_percent = 60;
    inject = '{
        enable: 1'b1,
        group: RamOutFifo,
        double_bit: 1'b0,
        bit_a: 10'd100,
        bit_b: 10'd0
    };
    run_chunks(6);
    inject = '0;
    drain();
    $display("  %0d corrected words", sec_events);
    end_case("single_bit", 1'b1, sec_events > 0);
  endtask

  // A chunk that takes 810 slots from its first to its last channel is still whole
  task automatic case_slow_chunk();
    begin_case("slow_chunk");
    set_streams(FmtC8, FmtC4, FmtC8, FmtC8, 13, 12, 11, 10);
    ready_percent = 100;
    pause_at = 200;
    pause_slots = 300;
    pause_done = 1'b0;
    fork
      run_chunks(4);
      begin
        repeat (ChunkPeriodCycles + 100) @(posedge clk);
        pause_request = 1'b1;
      end
    join
    drain();
    end_case("slow_chunk", 1'b1, pause_done);
  endtask

  task automatic case_reset();
    bit ok;
    begin_case("reset");
    set_streams(FmtC8, FmtC8, FmtC4, FmtC8, 13, 11, 9, 8);
    ready_percent = 50;
    ok = 1'b1;
    fork
      run_chunks(8);
      begin
        repeat (3 * ChunkPeriodCycles + 300) @(posedge clk);
        rst_n <= 1'b0;
        repeat (20) @(posedge clk);
        rst_n <= 1'b1;

        // Forget chunks that began before the RAM clear ended
        repeat (OutFifoBeats + 4) @(posedge clk);
        clear_request = 1'b1;
        wait (!clear_request);
      end
    join
    drain();
    end_case("reset", 1'b1, ok);
  endtask

  // Both engines deliver back-to-back units while the antenna streams run
  task automatic case_beam_both();
    begin_case("beam_both");
    set_streams(FmtC8, FmtC8, FmtC8, FmtC8, 13, 12, 11, 10);
    ready_percent = 100;
    beam_in_order = 1'b1;
    fork
      run_chunks(6);
      begin
        repeat (ChunkPeriodCycles / 2) @(posedge clk);
        fork
          beam_run(0, 20, 0, 0, 0);
          beam_run(1, 20, 0, 0, 0);
        join
        repeat (ChunkPeriodCycles) @(posedge clk);
        fork
          beam_run(0, 30, 0, 5, 40);
          beam_run(1, 30, 0, 5, 40);
        join

        // Spaced skip units on both engines
        fork
          for (int packet = 0; packet < 15; packet++) begin
            beam_packet(0, 1'b1, FmtC8, 0);
            beam_idle(0, $urandom_range(60, 30));
          end
          for (int packet = 0; packet < 15; packet++) begin
            beam_packet(1, 1'b1, out_fmt_e'(packet % 2), 0);
            beam_idle(1, $urandom_range(60, 30));
          end
        join
      end
    join
    drain();
    end_case("beam_both", 1'b1, beam_seen == beam_made);
  endtask

  // TREADY held low while both engines deliver, so the FIFO fills and drops whole packets
  task automatic case_beam_full();
    begin_case("beam_full");
    set_streams(FmtC8, FmtC4, FmtC8, FmtC8, 13, 13, 10, 8);
    ready_percent = 70;
    fork
      run_chunks(10);
      begin
        repeat (ChunkPeriodCycles) @(posedge clk);
        fork
          beam_run(0, 60, 30, 10, 20);
          beam_run(1, 60, 30, 10, 20);
          begin
            repeat (200) @(posedge clk);
            ready_hold_low = 1'b1;
            repeat (3000) @(posedge clk);
            ready_hold_low = 1'b0;
          end
        join
      end
    join
    drain();
    end_case("beam_full", 1'b0,
             beam_drops[0] + beam_drops[1] > 0 && beam_seen > 0 && drops_allowed());
  endtask

  // Long runs of skip units from both engines, each sent as its header alone
  task automatic case_beam_skip();
    begin_case("beam_skip");
    set_streams(FmtC4, FmtC8, FmtC4, FmtC8, 9, 13, 12, 8);
    ready_percent = 100;
    beam_in_order = 1'b1;
    fork
      run_chunks(4);
      begin
        repeat (ChunkPeriodCycles) @(posedge clk);
        fork
          beam_run(0, 40, 90, 0, 0);
          beam_run(1, 40, 90, 0, 3);
        join
      end
    join
    drain();
    end_case("beam_skip", 1'b1, beam_seen == beam_made && beam_made == 80);
  endtask

  // Both engines deliver skip headers back to back in the same cycles while
  // the antenna packets of a chunk boundary are on the output
  task automatic case_beam_skip_both();
    int run;
    int rounds;
    int antenna_before;
    int antenna_during;
    bit busy;
    begin_case("beam_skip_both");
    set_streams(FmtC8, FmtC8, FmtC8, FmtC8, 13, 12, 11, 10);
    ready_percent = 100;
    beam_in_order = 1'b1;
    run = 32;
    void'($value$plusargs("skip_run=%d", run));
    rounds = 3;
    busy   = 1'b1;
    fork
      run_chunks(5);
      begin
        for (int round = 0; round < rounds; round++) begin
          wait (chan_valid[0] && chan[0].chunk_first);
          wait (chan_valid[0] && chan[0].chunk_last);
          repeat (12 + 4 * round) @(posedge clk);
          antenna_before = antenna_headers;
          $display("  round %0d: %0d skip headers on each engine", round, run);
          fork
            beam_run(0, run, 100, 0, 0);
            beam_run(1, run, 100, 0, 0);
          join
          antenna_during = antenna_headers - antenna_before;
          $display("    %0d antenna packets left during the run", antenna_during);
          busy &= antenna_during > 0;
        end
      end
    join
    drain();
    end_case("beam_skip_both", 1'b1,
             beam_seen == beam_made && beam_made == 2 * rounds * run && busy);
  endtask

  // A lost row in a tail unit sets the RAM error flag of its beam packet and
  // arrives as zeros, the units around it keep their flags
  task automatic case_beam_lost_row();
    begin_case("beam_lost_row");
    set_streams(FmtC8, FmtC4, FmtC8, FmtC8, 13, 12, 10, 9);
    ready_percent = 80;
    beam_in_order = 1'b1;
    beam_clear_ram_flag = 1'b1;
    fork
      run_chunks(3);
      begin
        repeat (ChunkPeriodCycles) @(posedge clk);
        $display("  engine 0: rows 5 and 31 lost in two of five units");
        $display("  engine 1: rows 0 and 18 lost in two of four units");
        fork
          begin
            beam_packet(0, 1'b0, FmtC8, 0, ChunkRows, 5);
            beam_packet(0, 1'b0, FmtC8, 0);
            beam_packet(0, 1'b1, FmtC8, 0);
            beam_packet(0, 1'b0, FmtC4, 10, ChunkRows, ChunkRows - 1);
            beam_packet(0, 1'b0, FmtC4, 0);
            beam_idle(0, 1);
          end
          begin
            beam_packet(1, 1'b0, FmtC4, 0, ChunkRows, 0);
            beam_packet(1, 1'b1, FmtC8, 0);
            beam_packet(1, 1'b0, FmtC8, 5);
            beam_packet(1, 1'b0, FmtC8, 0, ChunkRows, 18);
            beam_idle(1, 1);
          end
        join
      end
    join
    drain();
    end_case("beam_lost_row", 1'b1, beam_seen == beam_made && beam_made == 9);
  endtask

  // One engine on its own takes a skip header in every cycle, alone and between
  // back-to-back data units, so nothing is dropped
  task automatic case_beam_skip_alone();
    begin_case("beam_skip_alone");
    set_streams(FmtC8, FmtC8, FmtC4, FmtC8, 13, 12, 10, 9);
    ready_percent = 100;
    beam_in_order = 1'b1;
    fork
      run_chunks(4);
      begin
        repeat (ChunkPeriodCycles) @(posedge clk);
        $display("  engine 0: 40 skip headers back to back");
        beam_run(0, 40, 100, 0, 0);
        beam_idle(0, 200);
        $display("  engine 1: 40 skip headers back to back");
        beam_run(1, 40, 100, 0, 0);
        beam_idle(1, 200);
        $display("  engine 0: one data unit and two skip headers, 12 times");
        for (int unit = 0; unit < 12; unit++) begin
          beam_packet(0, 1'b0, out_fmt_e'(unit % 3 == 2), 0);
          beam_packet(0, 1'b1, FmtC8, 0);
          beam_packet(0, 1'b1, FmtC8, 0);
        end
        beam_idle(0, 200);
        $display("  engine 1: 30 units back to back, half of them skips");
        beam_run(1, 30, 50, 0, 0);
      end
    join
    drain();
    end_case("beam_skip_alone", 1'b1, beam_seen == beam_made);
  endtask

  // One engine hands over a whole receive queue of units at the rate of the
  // ring's row path, runs of 15 skip headers each followed by a data unit,
  // while the other engine sends data units back to back. The first round
  // starts as the antenna packets of a chunk boundary are read. The second
  // holds TREADY low for the whole burst, so the bank must take it unread.
  task automatic case_beam_burst();
    int antenna_before;
    bit busy;
    bit burst_done;
    begin_case("beam_burst");
    set_streams(FmtC8, FmtC8, FmtC8, FmtC8, 13, 12, 11, 10);
    ready_percent = 100;
    beam_in_order = 1'b1;
    busy = 1'b1;
    fork
      run_chunks(8);
      begin
        for (int round = 0; round < 2; round++) begin
          wait (chan_valid[0] && chan[0].chunk_first);
          wait (chan_valid[0] && chan[0].chunk_last);
          repeat (12) @(posedge clk);
          antenna_before = antenna_headers;
          burst_done = 1'b0;
          if (round == 0) begin
            $display("  round 0: %0d units on engine 0, TREADY high", BurstPackets);
          end else begin
            $display("  round 1: %0d units on engine 0, TREADY low", BurstPackets);
          end
          ready_hold_low = round == 1;
          fork
            begin
              for (int run = 0; run < BurstPackets / 16; run++) begin
                for (int skip = 0; skip < 15; skip++) begin
                  beam_packet(0, 1'b1, FmtC8, 0);
                end
                beam_packet(0, 1'b0, FmtC8, 0);
              end
              beam_idle(0, 1);
              burst_done = 1'b1;
            end
            while (!burst_done) begin
              beam_packet(1, 1'b0, FmtC8, 0);
            end
          join
          beam_idle(1, 1);
          ready_hold_low = 1'b0;
          repeat (ChunkPeriodCycles) @(posedge clk);
          $display("    %0d antenna packets left, beam drops %0d and %0d so far",
                   antenna_headers - antenna_before, beam_drops[0], beam_drops[1]);
          if (round == 0) begin
            busy &= antenna_headers > antenna_before;
          end
        end
      end
    join
    drain();
    end_case("beam_burst", 1'b1, beam_seen == beam_made && busy);
  endtask

  // A header that arrives before the packet in progress is complete voids
  // that packet and is itself dropped, the packet after it is whole
  task automatic case_beam_cut();
    begin_case("beam_cut");
    set_streams(FmtC8, FmtC8, FmtC4, FmtC8, 13, 11, 10, 9);
    ready_percent = 100;
    fork
      run_chunks(3);
      begin
        repeat (ChunkPeriodCycles) @(posedge clk);
        fork
          begin
            beam_packet(0, 1'b0, FmtC8, 0);
            beam_packet(0, 1'b0, FmtC8, 0, 12);
            beam_packet(0, 1'b0, FmtC4, 0);
            beam_idle(0, 50);
            beam_packet(0, 1'b0, FmtC8, 0);
            beam_idle(0, 1);
          end
          beam_run(1, 6, 0, 0, 10);
        join
      end
    join
    drain();
    end_case("beam_cut", 1'b0, beam_drops[0] == 2 && beam_drops[1] == 0);
  endtask

  // Dumps of every stream mixed with antenna chunks and both beam engines
  task automatic case_spec_mixed();
    begin_case("spec_mixed");
    set_streams(FmtC8, FmtC4, FmtC8, FmtC8, 13, 12, 10, 8);
    ready_percent = 100;
    beam_in_order = 1'b1;
    fork
      run_chunks(10);
      begin
        repeat (ChunkPeriodCycles) @(posedge clk);
        fork
          beam_run(0, 12, 20, 10, 10);
          beam_run(1, 12, 20, 10, 10);
          spec_packets(0, 13, 6, 5);
          spec_packets(1, 8, 8, 20);
          spec_packets(2, 10, 6, 0);
          spec_packets(3, 12, 6, 10);
        join
      end
    join
    drain();
    end_case("spec_mixed", 1'b1, spec_seen == spec_made && spec_seen > 0 && beam_seen > 0);
  endtask

  // The output held back while every stream dumps, dump drops counted exactly
  task automatic case_spec_full();
    begin_case("spec_full");
    set_streams(FmtC8, FmtC8, FmtC4, FmtC8, 13, 9, 11, 8);
    ready_percent = 70;
    fork
      run_chunks(12);
      begin
        repeat (ChunkPeriodCycles) @(posedge clk);
        fork
          beam_run(0, 20, 30, 10, 20);
          spec_packets(0, 13, 9, 0);
          spec_packets(1, 13, 9, 0);
          spec_packets(2, 8, 12, 0);
          spec_packets(3, 13, 9, 0);
          begin
            repeat (300) @(posedge clk);
            ready_hold_low = 1'b1;
            repeat (5000) @(posedge clk);
            ready_hold_low = 1'b0;
          end
        join
      end
    join
    drain();
    end_case("spec_full", 1'b0, total(spec_drops) > 0 && spec_seen > 0 && drops_allowed());
  endtask


  // Every TREADY pattern in turn against antenna chunks of both formats, dumps
  // and both engines. Each step lasts two chunk periods.
  typedef struct {
    ready_pattern_e pattern;
    int             percent;
    int             period;
    int             hold_max;
    int             run_max;
  } ready_step_t;

  task automatic walk_ready_patterns();
    ready_step_t steps[$];
    steps = '{
        '{ReadySingleLow, 90, 0, 0, 0},
        '{ReadySingleLow, 40, 0, 0, 0},
        '{ReadyEveryNth, 100, 2, 0, 0},
        '{ReadyEveryNth, 100, 3, 0, 0},
        '{ReadyEveryNth, 100, 4, 0, 0},
        '{ReadyEveryNth, 100, 7, 0, 0},
        '{ReadyLowAtLast, 100, 0, 1, 0},
        '{ReadyLowAtLast, 100, 0, 7, 0},
        '{ReadyLowAtFirst, 100, 0, 1, 0},
        '{ReadyLowAtFirst, 100, 0, 7, 0},
        '{ReadyLowAtBoth, 100, 0, 3, 0},
        '{ReadyLowAtBoth, 60, 0, 2, 0},
        '{ReadyRuns, 100, 0, 0, 3},
        '{ReadyRuns, 100, 0, 0, 8},
        '{ReadyRuns, 100, 0, 0, 40},
        '{ReadyEveryNth, 100, 6, 0, 0}
    };
    foreach (steps[i]) begin
      ready_pattern = steps[i].pattern;
      ready_percent = steps[i].percent;
      ready_period = steps[i].period;
      ready_hold_max = steps[i].hold_max;
      ready_run_max = steps[i].run_max;
      $display("  TREADY %s, ready %0d%%, period %0d, hold up to %0d, runs up to %0d",
               steps[i].pattern.name(), steps[i].percent, steps[i].period, steps[i].hold_max,
               steps[i].run_max);
      repeat (2 * ChunkPeriodCycles) @(posedge clk);
    end
    ready_pattern = ReadyRandom;
    ready_percent = 100;
  endtask

  task automatic case_ready_patterns();
    begin_case("ready_patterns");
    set_streams(FmtC8, FmtC4, FmtC8, FmtC4, 13, 10, 8, 12);
    ready_percent = 100;
    boundary_stalls = 0;
    fork
      run_chunks(34);
      walk_ready_patterns();
      begin
        repeat (ChunkPeriodCycles / 3) @(posedge clk);
        fork
          beam_run(0, 420, 25, 10, 40);
          beam_run(1, 420, 25, 10, 40);
        join
      end
      begin
        repeat (ChunkPeriodCycles / 5) @(posedge clk);
        spec_integrations_all(2);
      end
    join
    drain();
    $display("  %0d boundary beats held with TREADY low", boundary_stalls);
    end_case("ready_patterns", 1'b0, drops_allowed() && boundary_stalls > 0 && beam_seen > 0 &&
             spec_seen > 0 && total(packets_seen) > 0);
  endtask

  // After a stall of 2,000 cycles at least two chunk boundaries in 8+8 (30
  // beats a stream) wait complete, and they must leave at one beat per cycle
  // once TREADY rises
  task automatic case_back_to_back();
    int bubbles;
    int beats;
    begin_case("back_to_back");
    set_streams(FmtC8, FmtC8, FmtC8, FmtC8, 13, 11, 10, 8);
    ready_percent = 100;
    bubbles = 0;
    fork
      run_chunks(42);
      begin
        for (int trial = 0; trial < 8; trial++) begin
          repeat (2 * ChunkPeriodCycles + trial * ChunkPeriodCycles / 8) @(posedge clk);
          ready_hold_low = 1'b1;
          repeat (2000) @(posedge clk);
          ready_hold_low = 1'b0;
          wait (tready);
          beats = 0;
          while (beats < 25 * NumStreams) begin
            @(posedge clk);
            if (tvalid && tready) begin
              beats++;
            end else begin
              bubbles++;
              $display("  trial %0d: TVALID %b TREADY %b after %0d beats of the backlog", trial,
                       tvalid, tready, beats);
              break;
            end
          end
        end
      end
    join
    drain();
    end_case("back_to_back", 1'b1, bubbles == 0);
  endtask

  // Each dump drop pulse must follow the first word of a dump packet that
  // never left, before the next first word of its stream
  function automatic int misplaced_spec_drops();
    int misplaced;
    misplaced = 0;
    for (int s = 0; s < NumStreams; s++) begin
      longint dropped[$];
      longint next_offer[$];
      for (int i = 0; i < offers[RegionDump].size(); i++) begin
        if (offers[RegionDump][i].stream != s || offers[RegionDump][i].received) begin
          continue;
        end
        dropped.push_back(offers[RegionDump][i].cycle);
        next_offer.push_back(64'h7fff_ffff_ffff_ffff);
        for (int j = i + 1; j < offers[RegionDump].size(); j++) begin
          if (offers[RegionDump][j].stream == s) begin
            next_offer[$] = offers[RegionDump][j].cycle;
            break;
          end
        end
      end
      if (dropped.size() != spec_drop_cycles[s].size()) begin
        misplaced++;
        $display("  stream %0d: %0d dump packets dropped, %0d drop pulses", s, dropped.size(),
                 spec_drop_cycles[s].size());
        continue;
      end
      foreach (dropped[i]) begin
        if (spec_drop_cycles[s][i] + 1 < dropped[i] || spec_drop_cycles[s][i] >= next_offer[i])
            begin
          misplaced++;
          $display("  stream %0d: drop pulse in cycle %0d, its packet started in cycle %0d",
                   s, spec_drop_cycles[s][i], dropped[i]);
        end
      end
    end
    return misplaced;
  endfunction

  // A stall shorter than the absorb figure while every stream dumps back to
  // back at 8,192 points drops dump packets only
  task automatic case_spec_drop_only();
    int stall_cycles;
    bit placed;
    begin_case("spec_drop_only");
    set_streams(FmtC8, FmtC8, FmtC8, FmtC8, 13, 13, 12, 10);
    ready_percent = 100;
    stall_cycles = 2000;
    void'($value$plusargs("spec_stall_cycles=%d", stall_cycles));
    fork
      run_chunks(13);
      begin
        repeat (ChunkPeriodCycles) @(posedge clk);
        fork
          spec_packets(0, 13, 8, 0);
          spec_packets(1, 13, 8, 0);
          spec_packets(2, 13, 8, 0);
          spec_packets(3 % NumStreams, 13, 8, 0);
          begin
            repeat (2 * ChunkPeriodCycles + 100) @(posedge clk);
            $display("  TREADY low for %0d cycles", stall_cycles);
            ready_hold_low = 1'b1;
            repeat (stall_cycles) @(posedge clk);
            ready_hold_low = 1'b0;
          end
        join
      end
    join
    drain();
    placed = misplaced_spec_drops() == 0;
    if (total(drops) != 0 || beam_drops[0] != 0 || beam_drops[1] != 0) begin
      $display("  antenna or beam packets dropped in a stall of %0d cycles", stall_cycles);
    end
    end_case("spec_drop_only", 1'b0, placed && total(spec_drops) > 0 && total(drops) == 0 &&
             beam_drops[0] == 0 && beam_drops[1] == 0 && drops_allowed());
  endtask

  // Run the same integrations on every stream at once
  task automatic spec_integrations_all(int integrations);
    dumps_running = NumStreams;
    for (int s = 0; s < NumStreams; s++) begin
      fork
        automatic int stream = s;
        begin
          spec_integrations(stream, log2n[stream], integrations);
          dumps_running--;
        end
      join_none
    end
    wait (dumps_running == 0);
  endtask

  // Dumps of one stream at the shortest integration (8,192 samples of
  // frames), whose last frame is dumped at the channel rate
  task automatic spec_integrations(int stream, int spec_log2n, int integrations);
    int packets;
    int busy_cycles;
    packets = spec_log2n <= 9 ? 1 : 1 << (spec_log2n - 9);
    busy_cycles = 7 * (1 << spec_log2n) / 4;
    for (int integration = 0; integration < integrations; integration++) begin
      spec_packets(stream, spec_log2n, packets, 0);
      repeat (ChunkPeriodCycles * 16 - busy_cycles) @(posedge clk);
    end
  endtask

  // Bursts on one engine: a receive queue of units in runs of 15 skip
  // headers and a data unit, then data units back to back, then skip headers
  // back to back, then a random mix
  task automatic beam_bursts(int engine);
    int region;
    region = engine == 0 ? RegionBank0 : RegionBank1;
    offer_phase[region] = 1;
    for (int run = 0; run < BurstPackets / 16; run++) begin
      for (int skip = 0; skip < 15; skip++) begin
        beam_packet(engine, 1'b1, FmtC8, 0);
      end
      beam_packet(engine, 1'b0, out_fmt_e'(run % 4 == 3), 0);
    end
    beam_idle(engine, $urandom_range(400, 100));
    offer_phase[region] = 2;
    beam_run(engine, 40, 0, 0, 0);
    beam_idle(engine, $urandom_range(400, 100));
    offer_phase[region] = 3;
    beam_run(engine, 48, 100, 0, 0);
    beam_idle(engine, $urandom_range(200, 50));
    offer_phase[region] = 4;
    beam_run(engine, 80, 40, 5, 30);
    offer_phase[region] = 0;
  endtask

  // Everything at once under random backpressure: antenna chunks, dumps of
  // every stream at the shortest integration and bursts on both engines. A
  // packet that leaves must be exact and in its region's order, and a packet
  // that does not must be counted and allowed by the drop rules.
  task automatic case_mixed_load();
    int illegal;
    begin_case("mixed_load");
    set_streams(FmtC8, FmtC8, FmtC4, FmtC8, 13, 12, 11, 10);
    ready_percent = 75;
    fork
      run_chunks(40);
      begin
        repeat (ChunkPeriodCycles / 3) @(posedge clk);
        fork
          beam_bursts(0);
          beam_bursts(1);
        join
      end
      begin
        repeat (ChunkPeriodCycles / 5) @(posedge clk);
        spec_integrations_all(2);
      end
    join
    drain();
    illegal = int'(!drops_allowed());

    // Every bank takes a run of P packets unread, so the first step drops nothing
    for (int engine = 0; engine < NumLinks; engine++) begin
      foreach (offers[RegionBank0+engine][i]) begin
        if (offers[RegionBank0+engine][i].phase == 1 && !offers[RegionBank0+engine][i].received)
            begin
          $display("  engine %0d: packet at %h of the first burst dropped", engine,
                   offers[RegionBank0+engine][i].stamp);
          illegal++;
        end
      end
    end
    end_case("mixed_load", 1'b0, illegal == 0 && beam_seen > 0 && spec_seen > 0 && total(
             packets_seen) > 0);
  endtask


  // Write pointers of the regions since the last reset, in beats
  int ram_pointer[NumRegions];

  // Traffic into one region only, or into all of them at once
  task automatic ram_traffic(int region, bit all_regions);
    fork
      if (all_regions || region == RegionAntenna) begin
        for (int s = 0; s < NumStreams; s++) begin
          enable[s] = s == 0;
        end
        run_chunks(3);
      end
      if (all_regions || region == RegionBank0 || region == RegionBank1) begin
        for (int engine = 0; engine < NumLinks; engine++) begin
          if (all_regions || region == RegionBank0 + engine) begin
            beam_packet(engine, 1'b0, FmtC8, 0);
            beam_packet(engine, 1'b1, FmtC8, 0);
            beam_packet(engine, 1'b0, FmtC4, 0);
            beam_packet(engine, 1'b1, FmtC4, 0);
            beam_idle(engine, 1);
          end
        end
      end
      if (all_regions || region == RegionDump) begin
        spec_packets(0, MaxLog2N, 1, 0);
        spec_packets(0, 8, 1, 0);
      end
    join
    repeat (100) @(posedge clk);
  endtask

  // Inject errors into every word written during the traffic, then expect one
  // event for each word read, at the word's address in its RAM
  task automatic ram_error_step(int region, bit all_regions, bit double_bit);
    int    expected[         $];
    int    seen    [         $];
    int    words;
    int    packets;
    int    first   [NumRegions];
    bit    kind_ok;
    string label;
    label = all_regions ? "every RAM" : region_name(region);
    $display("  %s, %s errors", label, double_bit ? "double-bit" : "single-bit");
    for (int r = 0; r < NumRegions; r++) begin
      first[r] = offers[r].size();
    end
    ecc_seen.delete();
    raw_output = double_bit;
    raw_beats = 0;
    raw_packets = 0;
    inject = '{
        enable: 1'b1,
        group: RamOutFifo,
        double_bit: double_bit,
        bit_a: double_bit ? 10'd300 : 10'd100,
        bit_b: 10'd310
    };
    ram_traffic(region, all_regions);
    inject = '0;
    repeat (1000) @(posedge clk);

    // Addresses of every word the offered packets were written to
    words   = 0;
    packets = 0;
    for (int r = 0; r < NumRegions; r++) begin
      int base;
      int size;
      base = r == RegionAntenna ? 0 : r == RegionBank0 ? Bank0Base : r == RegionBank1 ?
          Bank1Base : DumpBase;
      size = r == RegionAntenna ? OutFifoBeats : r == RegionDump ? DumpBeats : BankBeats;
      for (int i = first[r]; i < offers[r].size(); i++) begin
        for (int beat = 0; beat < offers[r][i].beats; beat++) begin
          expected.push_back(base + (ram_pointer[r] + beat) % size);
        end
        ram_pointer[r] = (ram_pointer[r] + offers[r][i].beats) % size;
        words += offers[r][i].beats;
        packets++;
      end
    end

    // Compare the events as sets, because reports of one cycle are serialized
    kind_ok = 1'b1;
    foreach (ecc_seen[i]) begin
      seen.push_back(ecc_seen[i].addr);
      kind_ok &= ecc_seen[i].ded == double_bit && ecc_seen[i].source == 0;
    end
    expected.sort();
    seen.sort();
    $display("    %0d words in %0d packets, %0d events", words, packets, seen.size());
    if (!kind_ok) begin
      $display("    an event has the wrong kind or a source other than 0");
      case_errors++;
    end
    if (seen != expected) begin
      case_errors++;
      for (int i = 0; i < 6 && i < expected.size(); i++) begin
        $display("    address %0d expected, %0d seen", expected[i], i < seen.size() ? seen[i] : -1);
      end
    end

    // Words with a double-bit error are sent as read, so only the framing is checked
    if (double_bit) begin
      if (raw_beats != words || raw_packets != packets) begin
        $display("    %0d beats in %0d packets left, %0d in %0d expected", raw_beats, raw_packets,
                 words, packets);
        case_errors++;
      end
      for (int s = 0; s < NumStreams; s++) begin
        model.made[s] -= model.expected[s].size();
        model.expected[s].delete();
        spec_made -= spec_expected[s].size();
        spec_expected[s].delete();
      end
      for (int engine = 0; engine < NumLinks; engine++) begin
        beam_made -= beam_expected[engine].size();
        beam_expected[engine].delete();
      end
    end
    raw_output = 1'b0;
  endtask

  // Single- and double-bit errors in each RAM of the output FIFO after a
  // reset, so that every write pointer starts at word 0
  task automatic case_ram_errors();
    begin_case("ram_errors");
    set_streams(FmtC8, FmtC8, FmtC8, FmtC8, 13, 12, 11, 10);
    ready_percent = 100;
    beam_in_order = 1'b1;
    $display("  banks at %0d and %0d, dump RAM at %0d", Bank0Base, Bank1Base, DumpBase);
    rst_n <= 1'b0;
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    wait (init_done);
    repeat (DumpBeats) @(posedge clk);
    for (int r = 0; r < NumRegions; r++) begin
      ram_pointer[r] = 0;
    end
    for (int r = 0; r < NumRegions; r++) begin
      ram_error_step(r, 1'b0, 1'b0);
      ram_error_step(r, 1'b0, 1'b1);
    end
    ram_error_step(RegionAntenna, 1'b1, 1'b0);
    drain();
    end_case("ram_errors", 1'b1, beam_seen == beam_made && spec_seen == spec_made);
  endtask

  // Let one-beat skip headers of the given engines complete in their banks
  // with TREADY low, then hold TREADY high and expect the backlog to leave at
  // one beat per cycle
  task automatic skip_backlog(int headers0, int headers1);
    int backlog;
    int cycles;
    ready_percent  = 100;
    ready_hold_low = 1'b1;
    beam_in_order  = 1'b1;
    repeat (4) @(posedge clk);
    if (tvalid) begin
      $display("  output not idle before the backlog");
      case_errors++;
    end
    $display("  TREADY low, %0d and %0d skip headers on engines 0 and 1", headers0, headers1);
    fork
      if (headers0 > 0) beam_run(0, headers0, 100, 0, 0);
      if (headers1 > 0) beam_run(1, headers1, 100, 0, 0);
    join
    repeat (50) @(posedge clk);
    if (beam_drops[0] + beam_drops[1] != 0) begin
      $display("  %0d and %0d beam drops before TREADY rose", beam_drops[0], beam_drops[1]);
    end

    // Release the output and watch the backlog leave
    backlog = headers0 + headers1;
    rate_expected = backlog;
    rate_beats = 0;
    rate_valid_low = 0;
    rate_ready_low = 0;
    rate_watch = 1'b1;
    ready_hold_low = 1'b0;
    for (int wait_cycles = 0; wait_cycles < 4 * backlog + 100 && rate_watch; wait_cycles++) begin
      @(posedge clk);
    end
    if (rate_watch) begin
      rate_watch = 1'b0;
      $display("  only %0d of %0d beats left", rate_beats, backlog);
      case_errors++;
      return;
    end
    cycles = int'(rate_last - rate_first + 1);
    $display("  %0d one-beat packets left in %0d cycles, TVALID low in %0d of them", backlog,
             cycles, rate_valid_low);
    if (rate_ready_low != 0) begin
      $display("  TREADY low in %0d cycles of the backlog", rate_ready_low);
      case_errors++;
    end
    if (rate_valid_low != 0 || cycles != backlog) begin
      $display("  backlog left at %0.2f beats per cycle, want 1", real'(backlog) / real'(cycles));
      case_errors++;
    end
  endtask

  // One bank holds a run of skip headers, as many as its P packets
  task automatic case_skip_rate_one_bank();
    int headers;
    begin_case("skip_rate_one_bank");
    headers = BurstPackets;
    void'($value$plusargs("skip_backlog=%d", headers));
    skip_backlog(headers, 0);
    drain();
    end_case("skip_rate_one_bank", 1'b1, beam_seen == beam_made && beam_made == headers);
  endtask

  // Both banks hold a run of skip headers at once
  task automatic case_skip_rate_both_banks();
    int headers;
    begin_case("skip_rate_both_banks");
    headers = BurstPackets;
    void'($value$plusargs("skip_backlog=%d", headers));
    skip_backlog(headers, headers);
    drain();
    end_case("skip_rate_both_banks", 1'b1, beam_seen == beam_made && beam_made == 2 * headers);
  endtask

  // Channels between the first channels of a restarted chunk, so that each
  // piece is granted its space before the next first channel closes it
  localparam int VoidSpacing = 4;

  // A whole packet of stream 0 is held inside its chunk while stream 1
  // restarts its chunk every few channels and then sends it whole. The
  // restarted pieces close as void behind the held packet, and the whole
  // packet of stream 1 completes long before the held one. Once the held
  // packet completes, the whole packet behind the void run must follow it
  // back to back.
  task automatic void_run_trial(out_fmt_e held_fmt, int voids, output int gap);
    int first;
    int held_beats;
    int whole_beats;
    longint ready_cycle;
    gap = -1;
    fmt[0] = held_fmt;
    fmt[1] = FmtC8;
    held_beats = (held_fmt == FmtC8 ? AntennaBeatsC8 : AntennaBeatsC4) + 1;
    whole_beats = AntennaBeatsC8 + 1;
    piece_plan[0].delete();
    piece_plan[1].delete();
    piece_plan[0].push_back('{start: 0, channels: ChunkChannels, hold_at: 200,
                              hold_slots: (voids + 1) * VoidSpacing + 40});
    for (int piece = 1; piece <= voids; piece++) begin
      piece_plan[1].push_back('{start: piece * VoidSpacing, channels: VoidSpacing, hold_at: -1,
                                hold_slots: 0});
    end
    piece_plan[1].push_back('{start: (voids + 1) * VoidSpacing, channels: ChunkChannels,
                              hold_at: -1, hold_slots: 0});
    first = departures.size();
    piece_active = 1'b1;
    piece_request = 1'b1;
    wait (!piece_request);
    wait (!piece_running);
    repeat (200) @(posedge clk);
    piece_active = 1'b0;
    missing[1] += voids;

    // Both whole packets left, the held one first
    if (departures.size() - first != held_beats + whole_beats) begin
      $display("  %0d beats left, want %0d", departures.size() - first, held_beats + whole_beats);
      case_errors++;
      return;
    end
    for (int i = first; i < departures.size(); i++) begin
      if (departures[i].region != RegionAntenna) begin
        $display("  beat of another region in the run");
        case_errors++;
        return;
      end
    end

    // The whole packet could have left on its own 15 cycles after its last
    // channel, so it waits only for the held packet
    ready_cycle = piece_last_cycle[1] + 15;
    if (ready_cycle >= departures[first].cycle) begin
      $display("  whole packet not complete before the held one left (%0d, %0d)", ready_cycle,
               departures[first].cycle);
      case_errors++;
      return;
    end
    gap = int'(departures[first+held_beats].cycle - departures[first+held_beats-1].cycle) - 1;
    $display("  %0d void packets behind a held %s packet", voids,
             held_fmt == FmtC8 ? "8+8" : "4+4");
    $display("    held header %0d cycles after its last channel",
             departures[first].cycle - piece_last_cycle[0]);
    $display("    %0d idle cycles between it and the whole packet, want 0", gap);
    if (gap != 0) begin
      case_errors++;
    end
  endtask

  task automatic case_void_run();
    int most;
    int gap_one;
    int gap_most;
    begin_case("void_run");
    set_streams(FmtC8, FmtC8, FmtC8, FmtC8, 13, 13, 13, 13);
    ready_percent = 100;

    // The held packet, the void packets and the whole packet share the order queue
    most = 2 * NumStreams - 2;
    for (int format = 0; format < 2; format++) begin
      void_run_trial(out_fmt_e'(format), 1, gap_one);
      void_run_trial(out_fmt_e'(format), most, gap_most);
      if (gap_one >= 0 && gap_most >= 0) begin
        $display("  idle cycles grew by %0d from 1 to %0d void packets", gap_most - gap_one, most);
      end
    end
    drain();
    end_case("void_run", 1'b0, drops[0] == 0 && drops[1] == 2 * (most + 1));
  endtask

  `include "tb_case.svh"

  initial begin
    errors = 0;
    known_failed = 0;
    load_known();
    feeding = 1'b0;
    stop_request = 1'b0;
    clear_request = 1'b0;
    cut_pending = 1'b0;
    cut_stream = 0;
    cut_after = 0;
    break_pending = 1'b0;
    break_done = 1'b0;
    break_slots = 0;
    break_left = 0;
    closed_over_count = 0;
    pause_request = 1'b0;
    pause_done = 1'b0;
    pause_at = 0;
    pause_slots = 0;
    pause_left = 0;
    feed_shift = 0;
    piece_active = 1'b0;
    piece_request = 1'b0;
    piece_running = 1'b0;
    rate_watch = 1'b0;
    ready_percent = 100;
    ready_hold_low = 1'b0;
    tready = 1'b0;
    chan_valid = '0;
    chan = '0;
    for (int engine = 0; engine < NumLinks; engine++) begin
      tail_drive[engine] = '0;
    end
    for (int s = 0; s < NumStreams; s++) begin
      spec_valid_drive[s] = 1'b0;
      spec_drive[s] = '0;
    end
    beam_stamp = 64'h0000_0123_4560_0000;
    spec_stamp = 64'h0000_0456_7800_0000;
    inject = '0;
    raw_output = 1'b0;
    node_id = 16'hbeef;
    antenna_headers = 0;
    in_packet = 1'b0;
    last_stalled = 1'b0;
    cycle = 0;
    last_channel_cycle = 0;
    model = new();

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done);
    @(posedge clk);
    $display("output FIFO cleared, %0d streams", NumStreams);

    // Check that the ring package gives the build's stated receive queue depth
    $display("beam banks of %0d packets, %0d beats each", BurstPackets, BankBeats);
    if (ebc_ring_pkg::rx_queue_depth(MaxLog2N, SkewRows) != BurstPackets) begin
      $display("  receive queue depth %0d in the ring package", ebc_ring_pkg::rx_queue_depth(
               MaxLog2N, SkewRows));
      $display("TEST packetizer_queue_depth FAIL");
      errors++;
    end

    if (case_on("plain")) case_plain();
    if (case_on("formats")) case_formats();
    if (case_on("random_ready")) case_random_ready();
    if (case_on("absorb")) case_absorb();
    if (case_on("long_stall")) case_long_stall();
    if (case_on("cut_chunk")) case_cut_chunk();
    if (NumStreams == 4 && case_on("broken_burst")) case_broken_burst();
    if (case_on("early_first")) case_early_first();
    if (NumStreams == 4 && case_on("spectrum_close_waiting")) case_spectrum_close_waiting();
    if (case_on("single_bit")) case_single_bit();
    if (case_on("reset")) case_reset();
    if (case_on("slow_chunk")) case_slow_chunk();
    if (case_on("beam_both")) case_beam_both();
    if (case_on("beam_full")) case_beam_full();
    if (case_on("beam_skip")) case_beam_skip();
    if (case_on("beam_skip_both")) case_beam_skip_both();
    if (case_on("beam_skip_alone")) case_beam_skip_alone();
    if (case_on("beam_lost_row")) case_beam_lost_row();
    if (case_on("beam_cut")) case_beam_cut();
    if (case_on("beam_burst")) case_beam_burst();
    if (NumStreams == 4 && case_on("spec_mixed")) case_spec_mixed();
    if (NumStreams == 4 && case_on("spec_full")) case_spec_full();
    if (case_on("mixed_load")) case_mixed_load();
    if (case_on("ready_patterns")) case_ready_patterns();
    if (case_on("back_to_back")) case_back_to_back();
    if (case_on("skip_rate_one_bank")) case_skip_rate_one_bank();
    if (case_on("skip_rate_both_banks")) case_skip_rate_both_banks();
    if (case_on("void_run")) case_void_run();
    if (NumStreams == 4 && case_on("spec_drop_only")) case_spec_drop_only();
    if (case_on("ram_errors")) case_ram_errors();

    case_check("packetizer");
    if (errors != 0) begin
      $fatal(1, "packetizer: %0d cases failed", errors);
    end
    if (known_failed != 0) begin
      $display("packetizer: %0d known failures, all other cases passed", known_failed);
    end else begin
      $display("packetizer: all cases passed");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (2_000_000) @(posedge clk);
    $display("TEST packetizer_watchdog FAIL");
    $fatal(1, "packetizer: cycle watchdog expired");
  end

endmodule
