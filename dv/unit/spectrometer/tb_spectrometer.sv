// Spectrometer unit test

module tb_spectrometer;

  import ebc_pkg::*;

  localparam int unsigned NumStreams = 4;
  localparam int unsigned MaxLog2N = 13;
  localparam int unsigned MaxWords = 7 * (1 << MaxLog2N) / 8;
  localparam longint FeedLatency = longint'(ResamplerLatency) + 2 * (longint'(1) << MaxLog2N) + 23;
  localparam longint ArmLead = 2 * 8192 + 1024;
  localparam longint ReleaseLag = FeedLatency + 8192 + 512;

  // One expected or received output packet
  typedef struct {
    out_hdr_t     header;
    logic [511:0] payload[$];
  } packet_t;

  // A setting of one stream from its count on
  typedef struct {
    longint      at;
    stream_cfg_t cfg;
  } change_t;

  // Expected dump packet with the history of each word for the RAM error case
  typedef struct {
    packet_t packet;
    bit      frame_ram_error;
    longint  power_history[][$];
    longint  count_history[][$];
  } expected_t;

  // Reference model of one stream's integrations, written from the specification
  class stream_model;
    int          stream;
    logic [15:0] node;
    change_t     history   [$];
    bit          active;
    longint      frame;
    int          log2n;
    int          words;
    frame_flags_t first_flags;
    frame_flags_t flags    [MaxWords];
    int          power     [MaxWords];
    bit          saturated [MaxWords];
    int          seen;

    int          frames_in;
    int          accumulated;
    int          left;
    frame_flags_t left_flags;
    longint      start;
    int          epoch;
    longint      sums      [MaxWords];
    longint      counts    [MaxWords];
    bit          marked    [MaxWords];
    longint      power_history[][$];
    longint      count_history[][$];

    expected_t   expected  [$];
    int          dumps;
    int          short_dumps;
    int          packets_made;

    function new(int index, logic [15:0] node_id);
      stream = index;
      node = node_id;
      power_history = new[MaxWords];
      count_history = new[MaxWords];
      clear();
    endfunction

    // Settings of the frame at a count
    function stream_cfg_t settings_of(longint at);
      stream_cfg_t cfg;
      cfg = history[0].cfg;
      foreach (history[k]) begin
        if (history[k].at <= at) begin
          cfg = history[k].cfg;
        end
      end
      return cfg;
    endfunction

    function void clear();
      active = 1'b0;
      frames_in = 0;
      for (int c = 0; c < MaxWords; c++) begin
        sums[c] = 0;
        counts[c] = 0;
        marked[c] = 1'b0;
        power_history[c].delete();
        count_history[c].delete();
      end
    endfunction

    // Take one channel as the spectrometer sees it
    function void take(chan_t channel, longint frame_count, bit taken);
      int c;
      c = int'(channel.channel);
      if (c == 0) begin
        active = taken;
        frame = frame_count;
        log2n = int'(channel.log2n);
        words = 7 * (1 << log2n) / 8;
        first_flags = channel.flags;
        seen = 0;
      end
      if (!active) begin
        return;
      end
      if (c != seen) begin
        $display("  model %0d: channel %0d out of order, expected %0d", stream, c, seen);
        active = 1'b0;
        return;
      end
      flags[c] = channel.flags;
      power[c] = int'(channel.c8.re) * int'(channel.c8.re) + int'(channel.c8.im) * int'(channel.c8.im);
      saturated[c] = channel.saturated;
      seen++;
      if (c == words - 1) begin
        active = 1'b0;
        end_frame();
      end
    endfunction

    function void end_frame();
      stream_cfg_t this_cfg;
      stream_cfg_t next_cfg;
      bit          flagged;
      bit          switched;
      bit          last;
      int          shortest;
      int          length;
      this_cfg = settings_of(frame);
      next_cfg = settings_of(frame + (longint'(1) << log2n));
      if (!this_cfg.spec_enable) begin
        return;
      end
      if (frames_in == 0) begin
        accumulated = 0;
        left = 0;
        left_flags = '0;
        start = frame;
        epoch = int'(this_cfg.epoch);
        for (int c = 0; c < words; c++) begin
          power_history[c].delete();
          count_history[c].delete();
          power_history[c].push_back(0);
          count_history[c].push_back(0);
        end
      end
      flagged = first_flags != '0;
      if (flagged) begin
        left++;
        left_flags |= first_flags;
      end else begin
        accumulated++;
      end
      for (int c = 0; c < words; c++) begin
        if (!flagged && flags[c] == '0) begin
          sums[c] += power[c];
          counts[c] += saturated[c];
        end else if (!flagged) begin
          marked[c] = 1'b1;
        end
        power_history[c].push_back(sums[c]);
        count_history[c].push_back(counts[c]);
      end
      frames_in++;
      shortest = 8192 >> log2n;
      length = int'(this_cfg.spec_frames) > shortest ? int'(this_cfg.spec_frames) : shortest;
      switched = this_cfg.enable != next_cfg.enable || this_cfg.log2n != next_cfg.log2n ||
          this_cfg.spec_enable != next_cfg.spec_enable ||
          this_cfg.spec_frames != next_cfg.spec_frames;
      last = frames_in >= length || switched;
      if (last) begin
        dump(switched && frames_in < length);
        frames_in = 0;
      end
    endfunction

    // Build the packets of a dump and clear the words
    function void dump(bit short_dump);
      int packets;
      int per_packet;
      dumps++;
      short_dumps += short_dump;
      per_packet = log2n == 8 ? 224 : 448;
      packets = words / per_packet;
      for (int j = 0; j < packets; j++) begin
        expected_t want;
        bit        any_marked;
        want.packet.header = '0;
        want.packet.header.kind = PktSpectrum;
        want.packet.header.stream = 8'(stream);
        want.packet.header.log2n = 8'(log2n);
        want.packet.header.timestamp = count_t'(start);
        want.packet.header.epoch = 16'(epoch);
        want.packet.header.node = node;
        want.packet.header.chunk = 8'(j);
        want.packet.header.payload_beats = 8'(per_packet / 8);
        want.packet.header.frames = 32'(accumulated);
        want.packet.header.reserved[31:16] = 16'(left);
        want.power_history = new[per_packet];
        want.count_history = new[per_packet];
        any_marked = 1'b0;
        for (int beat = 0; beat < per_packet / 8; beat++) begin
          want.packet.payload.push_back('0);
        end
        for (int k = 0; k < per_packet; k++) begin
          int c;
          c = j * per_packet + k;
          want.packet.payload[k/8][64*(k%8)+:64] = {15'd0, marked[c], 16'(counts[c]), 32'(sums[c])};
          want.power_history[k] = power_history[c];
          want.count_history[k] = count_history[c];
          any_marked |= marked[c];
          sums[c] = 0;
          counts[c] = 0;
          marked[c] = 1'b0;
        end
        want.packet.header.flags = 8'(left_flags) | (8'(any_marked) << SpecFlagRamError) |
            (8'(short_dump) << SpecFlagShort);
        want.frame_ram_error = left_flags.ecc;
        expected.push_back(want);
        packets_made++;
      end
    endfunction
  endclass

  logic                          clk;
  logic                          rst_n;
  count_t                        count;
  int                            phase;
  timebase_t                     time_base;
  logic         [          15:0] node_id;
  stream_sw_t   [NumStreams-1:0] sw;
  logic         [NumStreams-1:0] chan_valid;
  chan_t        [NumStreams-1:0] chan;
  longint                        chan_frame         [NumStreams];
  ecc_inject_t                   inject;
  logic                          spec_init_done;
  ecc_event_t                    spec_ecc;
  logic         [NumStreams-1:0] spec_valid;
  spec_out_t    [NumStreams-1:0] spec;
  logic         [NumStreams-1:0] dump;
  logic                          tvalid;
  logic                          tready;
  logic         [         511:0] tdata;
  logic                          tlast;
  logic                          pkt_init_done;
  ecc_event_t                    pkt_ecc;
  logic         [NumStreams-1:0] out_drop;
  logic         [  NumLinks-1:0] beam_drop;
  logic         [NumStreams-1:0] spec_drop;

  stream_model                   models             [NumStreams];

  // Feed state
  frame_flags_t                  frame_flags        [NumStreams];
  int                            ecc_from           [NumStreams];
  int                            flag_percent;
  int                            ecc_percent;

  // Output side
  int                            ready_percent;
  bit                            ready_hold_low;
  packet_t                       received;
  bit                            in_packet;
  int                            beats_left;
  bit                            ded_case;
  int                            case_errors;
  int                            errors;
  int                            drops              [NumStreams];
  int                            missing            [NumStreams];
  int                            matched            [NumStreams];
  int                            dumps_seen         [NumStreams];
  int                            antenna_packets;
  int                            ded_events;
  int                            sec_events;
  int                            incomplete_words;

  initial clk = 1'b0;
  always #8 clk = ~clk;

  ebc_spectrometer #(
      .NumStreams(NumStreams),
      .MaxLog2N  (MaxLog2N)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .time_i      (time_base),
      .sw_i        (sw),
      .chan_valid_i(chan_valid),
      .chan_i      (chan),
      .inject_i    (inject),
      .init_done_o (spec_init_done),
      .ecc_o       (spec_ecc),
      .out_valid_o (spec_valid),
      .out_o       (spec),
      .dump_o      (dump)
  );

  ebc_packetizer #(
      .NumStreams        (NumStreams),
      .MaxLog2N          (MaxLog2N),
      .SpectrometerEnable(1'b1)
  ) u_packetizer (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .time_i         (time_base),
      .node_id_i      (node_id),
      .chan_valid_i   (chan_valid),
      .chan_i         (chan),
      .tail_i         ('0),
      .spec_valid_i   (spec_valid),
      .spec_i         (spec),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tlast_o (tlast),
      .inject_i       ('0),
      .init_done_o    (pkt_init_done),
      .ecc_o          (pkt_ecc),
      .drop_o         (out_drop),
      .beam_drop_o    (beam_drop),
      .spec_drop_o    (spec_drop)
  );

  // Advance the time base in cycles 0, 2, 4 and 6 of every seven
  always @(posedge clk) begin
    phase <= phase == 6 ? 0 : phase + 1;
    if (phase % 2 == 0) begin
      count <= count + 1;
    end
  end

  assign time_base = '{locked: 1'b1, slot: phase % 2 == 0, count: count};

  // Feed every enabled stream in kept-channel order, seven of every eight slots
  always @(posedge clk) begin
    chan_valid <= '0;
    if (time_base.slot) begin
      longint x;
      x = longint'(count) - FeedLatency;
      for (int s = 0; s < NumStreams; s++) begin
        stream_cfg_t cfg;
        longint      length;
        longint      frame;
        longint      u;
        int          c;
        chan_t       channel;
        cfg = models[s].settings_of(x);
        if (!cfg.enable) begin
          continue;
        end
        length = longint'(1) << cfg.log2n;
        frame = x - x % length;
        u = x - frame;
        if (u % 8 == 7) begin
          continue;
        end
        c = int'(7 * (u / 8) + u % 8);
        if (c == 0) begin
          frame_flags[s] = '0;
          ecc_from[s] = -1;
          if ($urandom_range(99, 0) < flag_percent) begin
            frame_flags[s] = frame_flags_t'(1 << $urandom_range(4, 0));
          end
          if ($urandom_range(99, 0) < ecc_percent) begin
            ecc_from[s] = $urandom_range(int'(7 * length / 8) - 1, 0);
          end
        end
        channel = '0;
        channel.log2n = cfg.log2n;
        channel.fmt = cfg.out_fmt;
        channel.epoch = cfg.epoch;
        channel.channel = 13'(c);
        if (cfg.log2n == 4'd8) begin
          channel.chunk_index = index_t'((frame - frame % 512) % 8192);
          channel.chunk_first = c == 0 && frame % 512 == 0;
          channel.chunk_last = c == 223 && frame % 512 == 256;
        end else begin
          channel.chunk_index = index_t'((frame + 512 * (c / 448)) % 8192);
          channel.chunk_first = c % 448 == 0;
          channel.chunk_last = c % 448 == 447;
        end
        channel.flags = frame_flags[s];
        if (ecc_from[s] >= 0 && c >= ecc_from[s]) begin
          channel.flags.ecc = 1'b1;
        end
        channel.saturated = $urandom_range(9, 0) == 0;
        if ($urandom_range(15, 0) == 0) begin
          channel.c8.re = $urandom_range(1, 0) ? 8'sd127 : -8'sd127;
          channel.c8.im = $urandom_range(1, 0) ? 8'sd127 : -8'sd127;
        end else begin
          channel.c8.re = 8'($signed($urandom_range(254, 0)) - 127);
          channel.c8.im = 8'($signed($urandom_range(254, 0)) - 127);
        end
        channel.c4 = cplx4_t'($urandom);
        chan_valid[s] <= 1'b1;
        chan[s] <= channel;
        chan_frame[s] <= frame;
      end
    end
  end

  // Show the model what the spectrometer samples in this edge
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NumStreams; s++) begin
        models[s].clear();
      end
    end else begin
      for (int s = 0; s < NumStreams; s++) begin
        if (chan_valid[s]) begin
          models[s].take(chan[s], chan_frame[s], spec_init_done);
          match_spec(s);
        end
      end
    end
  end

  // Drive TREADY
  always @(posedge clk) begin
    tready <= !ready_hold_low && $urandom_range(99, 0) < ready_percent;
  end

  packet_t arrived[NumStreams][$];

  function automatic bit older(out_hdr_t a, out_hdr_t b);
    return a.timestamp < b.timestamp || (a.timestamp == b.timestamp && a.chunk < b.chunk);
  endfunction

  // Pair arrived dumps with expected ones. A packet can leave before its
  // dump's last channel reaches the model, so either side may wait.
  task automatic match_spec(int s);
    while (arrived[s].size() > 0 && models[s].expected.size() > 0) begin
      out_hdr_t have;
      out_hdr_t want;
      have = arrived[s][0].header;
      want = models[s].expected[0].packet.header;
      if (have.timestamp == want.timestamp && have.chunk == want.chunk) begin
        check_spec(arrived[s].pop_front(), models[s].expected.pop_front());
      end else if (older(want, have)) begin
        void'(models[s].expected.pop_front());
        missing[s]++;
      end else begin
        $display("  stream %0d: unexpected dump at %h chunk %0d", s, have.timestamp, have.chunk);
        void'(arrived[s].pop_front());
        case_errors++;
      end
    end
  endtask

  // Check a dump packet against its expected packet
  task automatic check_spec(packet_t packet, expected_t want);
    int        s;
    logic [7:0] flags_want;
    bit        any_marked;
    s = int'(packet.header.stream);
    matched[s]++;
    if (packet.payload.size() != want.packet.payload.size()) begin
      $display("  stream %0d: %0d payload beats, want %0d", s, packet.payload.size(),
               want.packet.payload.size());
      case_errors++;
      return;
    end

    // Compare every word, an incomplete one after a RAM error by its history
    any_marked = 1'b0;
    for (int k = 0; k < 8 * packet.payload.size(); k++) begin
      logic [63:0] seen_word;
      logic [63:0] want_word;
      seen_word = packet.payload[k/8][64*(k%8)+:64];
      want_word = want.packet.payload[k/8][64*(k%8)+:64];
      any_marked |= seen_word[48];
      if (seen_word !== want_word) begin
        bit ok;
        ok = 1'b0;
        if (ded_case && seen_word[48] && seen_word[63:49] == '0) begin
          longint total_power;
          longint total_count;
          total_power = want.power_history[k][$];
          total_count = want.count_history[k][$];
          for (int f = 0; f < want.power_history[k].size(); f++) begin
            if (longint'(seen_word[31:0]) == total_power - want.power_history[k][f] &&
                longint'(seen_word[47:32]) == total_count - want.count_history[k][f]) begin
              ok = 1'b1;
            end
          end
        end
        if (ok) begin
          incomplete_words++;
        end else begin
          if (case_errors < 5) begin
            $display("  stream %0d dump %h chunk %0d word %0d: %h, want %h", s,
                     packet.header.timestamp, packet.header.chunk, k, seen_word, want_word);
          end
          case_errors++;
        end
      end
    end

    // Bit 4 follows the words actually received when RAM errors are injected
    flags_want = want.packet.header.flags;
    if (ded_case) begin
      flags_want[SpecFlagRamError] = any_marked || want.frame_ram_error;
    end
    want.packet.header.flags = flags_want;
    if (packet.header !== want.packet.header) begin
      if (case_errors < 5) begin
        $display("  stream %0d dump header %h", s, packet.header);
        $display("  %0s want header %h", "", want.packet.header);
      end
      case_errors++;
    end
  endtask

  // Collect output packets
  always @(posedge clk) begin
    if (!rst_n) begin
      in_packet = 1'b0;
    end else begin
      if (tvalid && tready) begin
        if (!in_packet) begin
          received.header = out_hdr_t'(tdata);
          received.payload.delete();
          beats_left = int'(received.header.payload_beats);
          in_packet = 1'b1;
        end else begin
          received.payload.push_back(tdata);
          beats_left--;
        end
        if (tlast != (beats_left == 0)) begin
          $display("  TLAST wrong");
          case_errors++;
        end
        if (tlast) begin
          in_packet = 1'b0;
          if (received.header.kind == PktSpectrum && received.header.stream < NumStreams) begin
            arrived[received.header.stream].push_back(received);
            match_spec(int'(received.header.stream));
          end else if (received.header.kind == PktSpectrum) begin
            $display("  dump packet of stream %0d", received.header.stream);
            case_errors++;
          end else begin
            antenna_packets++;
          end
        end
      end
      for (int s = 0; s < NumStreams; s++) begin
        drops[s] += int'(spec_drop[s]);
        dumps_seen[s] += int'(dump[s]);
      end
      ded_events += int'(spec_ecc.ded);
      sec_events += int'(spec_ecc.sec);
    end
  end

  // Arm new settings of one stream at count at, and release them later
  task automatic arm(int s, stream_cfg_t cfg, longint at);
    change_t change;
    if (sw[s].pending) begin
      $fatal(1, "tb: stream %0d armed twice", s);
    end
    if (longint'(count) - FeedLatency > at - ArmLead) begin
      $fatal(1, "tb: arm of stream %0d at %0d is too late", s, at);
    end
    change.at = at;
    change.cfg = cfg;
    models[s].history.push_back(change);
    sw[s].next = cfg;
    sw[s].at = count_t'(at);
    sw[s].pending = 1'b1;
  endtask

  // Release an arm once every unit holds data past its count
  always @(posedge clk) begin
    for (int s = 0; s < NumStreams; s++) begin
      if (sw[s].pending && longint'(count) >= longint'(sw[s].at) + ReleaseLag) begin
        sw[s].cur = sw[s].next;
        sw[s].pending = 1'b0;
      end
    end
  end

  function automatic stream_cfg_t make_cfg(bit enable, int log2n, int frames, int epoch);
    stream_cfg_t cfg;
    cfg = '0;
    cfg.enable = enable;
    cfg.log2n = log2n_t'(log2n);
    cfg.spec_frames = 16'(frames);
    cfg.spec_enable = 1'b1;
    cfg.epoch = 16'(epoch);
    return cfg;
  endfunction

  // First frame boundary of 8,192 that can still be armed
  function automatic longint next_landing();
    longint x;
    x = longint'(count) - FeedLatency + ArmLead;
    return x - x % 8192 + 8192;
  endfunction

  task automatic wait_feed(longint x);
    wait (longint'(count) - FeedLatency >= x);
  endtask

  task automatic wait_released();
    for (int s = 0; s < NumStreams; s++) begin
      wait (!sw[s].pending);
    end
  endtask

  int case_drops  [NumStreams];
  int case_dumps  [NumStreams];
  int case_shorts [NumStreams];
  string case_name;

  task automatic begin_case(string name);
    case_name = name;
    $display("case %s", name);
    case_errors = 0;
    for (int s = 0; s < NumStreams; s++) begin
      case_drops[s] = drops[s];
      case_dumps[s] = models[s].dumps;
      case_shorts[s] = models[s].short_dumps;
    end
  endtask

  function automatic int dumps_in_case(int s);
    return models[s].dumps - case_dumps[s];
  endfunction

  function automatic int shorts_in_case(int s);
    return models[s].short_dumps - case_shorts[s];
  endfunction

  function automatic int drops_in_case();
    int total;
    total = 0;
    for (int s = 0; s < NumStreams; s++) begin
      total += drops[s] - case_drops[s];
    end
    return total;
  endfunction

  task automatic end_case(bit condition, string what);
    if (!condition) begin
      $display("  %s", what);
      case_errors++;
    end
    if (case_errors == 0) begin
      $display("TEST spectrometer_%s PASS", case_name);
    end else begin
      $display("TEST spectrometer_%s FAIL (%0d errors)", case_name, case_errors);
      errors++;
    end
  endtask

  // Several lengths at once, with flagged frames and one length raised to the minimum
  task automatic case_lengths();
    longint at;
    begin_case("lengths");
    flag_percent = 10;
    ecc_percent = 5;
    at = next_landing();
    arm(0, make_cfg(1, 8, 40, 11), at);
    arm(1, make_cfg(1, 10, 9, 12), at);
    arm(2, make_cfg(1, 13, 2, 13), at);
    arm(3, make_cfg(1, 10, 3, 14), at);
    wait_feed(at + 3 * 16384 + 100);
    $display("  %0d, %0d, %0d and %0d dumps", dumps_in_case(0), dumps_in_case(1),
             dumps_in_case(2), dumps_in_case(3));
    end_case(dumps_in_case(0) >= 4 && dumps_in_case(1) >= 5 && dumps_in_case(2) >= 3 &&
             dumps_in_case(3) >= 5 && drops_in_case() == 0, "too few dumps or a drop");
  endtask

  // Many flagged frames and channels
  task automatic case_flagged();
    longint at;
    begin_case("flagged");
    wait_released();
    flag_percent = 45;
    ecc_percent = 25;
    at = next_landing();
    arm(0, make_cfg(1, 9, 20, 21), at);
    arm(1, make_cfg(1, 11, 6, 22), at);
    arm(2, make_cfg(1, 12, 3, 23), at);
    arm(3, make_cfg(1, 8, 33, 24), at);
    wait_feed(at + 2 * 12288 + 100);
    end_case(drops_in_case() == 0, "a drop");
  endtask

  // A length change in both directions in mid-integration
  task automatic case_length_change();
    longint at;
    longint cut;
    int     shorts_down;
    int     shorts_up;
    begin_case("length_change");
    wait_released();
    flag_percent = 8;
    ecc_percent = 3;
    at = next_landing();
    arm(0, make_cfg(1, 8, 200, 31), at);
    arm(1, make_cfg(1, 10, 16, 32), at);
    arm(2, make_cfg(1, 13, 6, 33), at);
    arm(3, make_cfg(1, 9, 0, 34), at);
    wait_released();
    shorts_down = shorts_in_case(2);
    shorts_up = shorts_in_case(0);
    cut = at + 4 * 8192;
    arm(2, make_cfg(1, 8, 0, 35), cut);
    arm(0, make_cfg(1, 13, 3, 36), cut + 8192);
    wait_feed(cut + 8192 + 3 * 8192 + 100);
    shorts_down = shorts_in_case(2) - shorts_down;
    shorts_up = shorts_in_case(0) - shorts_up;
    $display("  short dumps 8,192 to 256: %0d, 256 to 8,192: %0d", shorts_down, shorts_up);
    end_case(shorts_down == 1 && shorts_up == 1 && drops_in_case() == 0,
             "not one short dump each, or a drop");
  endtask

  // An integration length change cuts short, an epoch change does not
  task automatic case_settings();
    longint at;
    longint cut;
    int     shorts_before;
    int     shorts_cut;
    int     dumps_off;
    stream_cfg_t off;
    begin_case("settings");
    wait_released();
    flag_percent = 5;
    ecc_percent = 0;
    at = next_landing();
    arm(0, make_cfg(1, 10, 40, 41), at);
    arm(1, make_cfg(1, 10, 40, 42), at);
    arm(2, make_cfg(1, 11, 10, 43), at);
    arm(3, make_cfg(1, 12, 8, 44), at);
    wait_released();
    shorts_before = shorts_in_case(1);
    shorts_cut = shorts_in_case(0);
    dumps_off = dumps_in_case(3);
    cut = at + 4 * 8192;
    off = make_cfg(1, 12, 8, 47);
    off.spec_enable = 1'b0;
    arm(0, make_cfg(1, 10, 48, 45), cut);
    arm(1, make_cfg(1, 10, 40, 46), cut);
    arm(3, off, cut);
    wait_feed(cut + 40 * 1024 + 100);
    shorts_cut = shorts_in_case(0) - shorts_cut;
    dumps_off = dumps_in_case(3) - dumps_off;
    $display("  stream 0 short dumps %0d, stream 1 short dumps %0d, stream 3 dumps %0d",
             shorts_cut, shorts_in_case(1) - shorts_before, dumps_off);
    end_case(shorts_cut == 1 && shorts_in_case(1) == shorts_before && dumps_off == 1 &&
             drops_in_case() == 0, "wrong short dumps, a dump after turning off, or a drop");
  endtask

  // Shortest integrations with the output held back
  task automatic case_backpressure();
    longint at;
    begin_case("backpressure");
    wait_released();
    flag_percent = 5;
    ecc_percent = 2;
    at = next_landing();
    arm(0, make_cfg(1, 8, 0, 51), at);
    arm(1, make_cfg(1, 8, 1, 52), at);
    arm(2, make_cfg(1, 13, 1, 53), at);
    arm(3, make_cfg(1, 8, 32, 54), at);
    wait_feed(at + 200);
    ready_percent = 35;
    repeat (30000) @(posedge clk);
    for (int stall = 0; stall < 3; stall++) begin
      ready_hold_low = 1'b1;
      repeat ($urandom_range(10000, 7000)) @(posedge clk);
      ready_hold_low = 1'b0;
      repeat (8000) @(posedge clk);
    end
    ready_percent = 100;
    wait_feed(at + 8 * 8192 + 100);
    $display("  %0d drops, %0d dumps of stream 2", drops_in_case(), dumps_in_case(2));
    end_case(drops_in_case() > 0 && dumps_in_case(2) >= 6, "no drop or too few dumps");
  endtask

  // Double-bit errors injected into the accumulator RAMs
  task automatic case_double_bit();
    longint at;
    int     ded_before;
    int     incomplete_before;
    begin_case("double_bit");
    wait_released();
    flag_percent = 0;
    ecc_percent = 0;
    at = next_landing();
    for (int s = 0; s < NumStreams; s++) begin
      arm(s, make_cfg(1, 10, 8, 61 + s), at);
    end
    wait_feed(at + 8 * 1024 + 3 * 1024);
    ded_case = 1'b1;
    ded_before = ded_events;
    incomplete_before = incomplete_words;
    inject = '{enable: 1'b1, group: RamSpectrum, double_bit: 1'b1, bit_a: 10'd3, bit_b: 10'd40};
    repeat (1500) @(posedge clk);
    inject = '0;
    wait_feed(at + 4 * 8 * 1024 + 100);
    $display("  %0d double-bit errors, %0d incomplete words", ded_events - ded_before,
             incomplete_words - incomplete_before);
    end_case(ded_events > ded_before && incomplete_words > incomplete_before &&
             drops_in_case() == 0, "no error seen or a drop");
    ded_case = 1'b0;
  endtask

  // Single-bit errors are corrected, so every dump stays exact
  task automatic case_single_bit();
    longint at;
    int     sec_before;
    int     ded_before;
    int     incomplete_before;
    begin_case("single_bit");
    wait_released();
    flag_percent = 0;
    ecc_percent = 0;
    at = next_landing();
    for (int s = 0; s < NumStreams; s++) begin
      arm(s, make_cfg(1, 10, 8, 81 + s), at);
    end
    wait_feed(at + 8 * 1024 + 3 * 1024);
    sec_before = sec_events;
    ded_before = ded_events;
    incomplete_before = incomplete_words;
    inject = '{enable: 1'b1, group: RamSpectrum, double_bit: 1'b0, bit_a: 10'd5, bit_b: 10'd0};
    repeat (1500) @(posedge clk);
    inject = '0;
    wait_feed(at + 4 * 8 * 1024 + 100);
    $display("  %0d corrected errors", sec_events - sec_before);
    end_case(sec_events > sec_before && ded_events == ded_before &&
             incomplete_words == incomplete_before && drops_in_case() == 0,
             "no corrected error seen, or a word changed");
  endtask

  // Core reset in mid-integration
  task automatic case_reset();
    longint at;
    int     matched_before;
    begin_case("reset");
    wait_released();
    flag_percent = 5;
    ecc_percent = 2;
    at = next_landing();
    arm(0, make_cfg(1, 8, 50, 71), at);
    arm(1, make_cfg(1, 10, 10, 72), at);
    arm(2, make_cfg(1, 13, 3, 73), at);
    arm(3, make_cfg(1, 11, 5, 74), at);
    wait_feed(at + 8192 + 5000);
    rst_n <= 1'b0;
    repeat (20) @(posedge clk);
    // Packets in flight are lost, and a dump pulse of a last frame cut by the reset has no model dump
    for (int s = 0; s < NumStreams; s++) begin
      models[s].expected.delete();
      arrived[s].delete();
      dumps_seen[s] = models[s].dumps;
    end
    rst_n <= 1'b1;
    @(posedge clk);
    if (tvalid) begin
      $display("  TVALID high after reset");
      case_errors++;
    end
    matched_before = matched[2];
    wait_feed(at + 8192 + 5000 + 6 * 8192);
    $display("  stream 2 dumps matched after reset %0d", matched[2] - matched_before);
    end_case(matched[2] - matched_before >= 16 && drops_in_case() == 0,
             "no dump after reset or a drop");
  endtask

  // Stop every stream, which ends every integration
  task automatic case_stop();
    longint at;
    begin_case("stop");
    wait_released();
    at = next_landing();
    for (int s = 0; s < NumStreams; s++) begin
      arm(s, make_cfg(0, 10, 0, 81 + s), at);
    end
    wait_feed(at + 8192);
    repeat (4000) @(posedge clk);
    for (int s = 0; s < NumStreams; s++) begin
      missing[s] += models[s].expected.size();
      models[s].expected.delete();
      if (arrived[s].size() != 0) begin
        $display("  stream %0d: %0d dumps never expected", s, arrived[s].size());
        case_errors++;
      end
      if (missing[s] != drops[s]) begin
        $display("  stream %0d: %0d packets missing, %0d drops counted", s, missing[s], drops[s]);
        case_errors++;
      end
      if (dumps_seen[s] != models[s].dumps) begin
        $display("  stream %0d: %0d dump pulses, %0d dumps in the model", s, dumps_seen[s],
                 models[s].dumps);
        case_errors++;
      end
    end
    end_case(shorts_in_case(0) + shorts_in_case(1) + shorts_in_case(2) + shorts_in_case(3) >= 1,
             "no short dump at the stop");
  endtask

  `include "tb_case.svh"

  initial begin
    errors = 0;
    phase = 0;
    count = 64'h0000_0312_0000_0000 + 64'($urandom_range(1 << 16, 0));
    node_id = 16'h5eed;
    inject = '0;
    chan_valid = '0;
    chan = '0;
    ready_percent = 100;
    ready_hold_low = 1'b0;
    ded_case = 1'b0;
    in_packet = 1'b0;
    flag_percent = 0;
    ecc_percent = 0;
    incomplete_words = 0;
    ded_events = 0;
    sec_events = 0;
    antenna_packets = 0;
    for (int s = 0; s < NumStreams; s++) begin
      change_t first;
      models[s] = new(s, node_id);
      first.at = 0;
      first.cfg = make_cfg(0, 13, 0, 0);
      models[s].history.push_back(first);
      sw[s] = '0;
      sw[s].cur = first.cfg;
      sw[s].next = first.cfg;
      drops[s] = 0;
      missing[s] = 0;
      matched[s] = 0;
      dumps_seen[s] = 0;
      frame_flags[s] = '0;
      ecc_from[s] = -1;
    end

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (spec_init_done && pkt_init_done);
    $display("spectrometer RAMs cleared, %0d streams", NumStreams);

    if (case_on("lengths")) case_lengths();
    if (case_on("flagged")) case_flagged();
    if (case_on("length_change")) case_length_change();
    if (case_on("settings")) case_settings();
    if (case_on("backpressure")) case_backpressure();
    if (case_on("double_bit")) case_double_bit();
    if (case_on("single_bit")) case_single_bit();
    if (case_on("reset")) case_reset();
    if (case_on("stop")) case_stop();

    case_check("spectrometer");
    $display("spectrometer: %0d antenna packets passed by", antenna_packets);
    if (errors != 0) begin
      $fatal(1, "spectrometer: %0d cases failed", errors);
    end
    $display("spectrometer: all cases passed");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (3_000_000) @(posedge clk);
    $display("TEST spectrometer_watchdog FAIL");
    $fatal(1, "spectrometer: cycle watchdog expired");
  end

endmodule
