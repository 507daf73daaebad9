// Ring reference model

  typedef enum int {
    ActGenerate,
    ActSkip,
    ActCombine,
    ActForward
  } action_e;

  // Quarter-wave table of the rotator, rounded half away from zero
  int quarter[1024];

  function automatic void build_quarter();
    real angle;
    real value;
    for (int index = 0; index < 1024; index++) begin
      angle = 2.0 * 3.14159265358979323846 * (real'(index) + 0.5) / 4096.0;
      value = 131071.0 * $sin(angle);
      if (value >= 0.0) quarter[index] = int'($floor(value + 0.5));
      else quarter[index] = -int'($floor(-value + 0.5));
    end
  endfunction

  function automatic void sin_cos(logic [31:0] theta, output longint sine, output longint cosine);
    logic [11:0] address;
    int          index;
    address = theta[31:20];
    index   = int'(address[9:0]);
    case (address[11:10])
      2'd0: begin
        sine   = quarter[index];
        cosine = quarter[1023-index];
      end
      2'd1: begin
        sine   = quarter[1023-index];
        cosine = -quarter[index];
      end
      2'd2: begin
        sine   = -quarter[index];
        cosine = -quarter[1023-index];
      end
      default: begin
        sine   = -quarter[1023-index];
        cosine = quarter[index];
      end
    endcase
  endfunction

  function automatic longint clip18(longint value, ref bit clipped);
    if (value > 131071) begin
      clipped = 1;
      return 131071;
    end
    if (value < -131071) begin
      clipped = 1;
      return -131071;
    end
    return value;
  endfunction

  // Reflected CRC-32, bit 0 of every word first
  function automatic logic [31:0] crc_bits(logic [31:0] state, logic [FlitWidth-1:0] word,
                                           int bits);
    for (int k = 0; k < bits; k++) begin
      state = (state >> 1) ^ ((state[0] ^ word[k]) ? 32'hEDB8_8320 : 32'h0);
    end
    return state;
  endfunction

  class ring_packet;
    int     kind;
    int     beam;
    int     stream;
    longint ts;
    int     log2n;
    int     chunk;
    int     beam_epoch;
    int     stream_epoch;
    int     contributors;
    int     flags;
    int     hops;
    int     re           [ChunkRows] [BeamLanes];
    int     im           [ChunkRows] [BeamLanes];
    // Reserved bits 511:504 of each payload flit
    int     marks        [ChunkRows];

    function new();
      kind = 0;
      flags = 0;
      hops = 0;
      contributors = 0;
      foreach (re[r, i]) begin
        re[r][i] = 0;
        im[r][i] = 0;
      end
      foreach (marks[r]) marks[r] = 0;
    endfunction

    function ring_packet clone();
      ring_packet copy = new();
      copy.kind = kind;
      copy.beam = beam;
      copy.stream = stream;
      copy.ts = ts;
      copy.log2n = log2n;
      copy.chunk = chunk;
      copy.beam_epoch = beam_epoch;
      copy.stream_epoch = stream_epoch;
      copy.contributors = contributors;
      copy.flags = flags;
      copy.hops = hops;
      copy.re = re;
      copy.im = im;
      copy.marks = marks;
      return copy;
    endfunction

    // Fill the payload with uniform values in [-amplitude, amplitude]. A
    // method keeps the loop out of the module functions, where Verilator
    // would unroll it at every call.
    function void fill(int amplitude);
      foreach (re[r, i]) begin
        re[r][i] = int'($urandom_range(0, 2 * amplitude)) - amplitude;
        im[r][i] = int'($urandom_range(0, 2 * amplitude)) - amplitude;
      end
    endfunction

    // Fill the payload within margin of the largest real and the most
    // negative imaginary part
    function void fill_near_limit(int margin);
      foreach (re[r, i]) begin
        re[r][i] = 131071 - int'($urandom_range(0, margin));
        im[r][i] = -131071 + int'($urandom_range(0, margin));
      end
    endfunction

    function int flit_count();
      return kind == 1 ? 1 : RingPacketFlits;
    endfunction

    function logic [FlitWidth-1:0] header(bit with_crc);
      logic [FlitWidth-1:0] flit;
      flit = '0;
      flit[7:0] = 8'(kind);
      flit[15:8] = 8'(beam);
      flit[23:16] = 8'(stream);
      flit[87:24] = 64'(ts);
      flit[95:88] = 8'(log2n);
      flit[103:96] = 8'(chunk);
      flit[119:104] = 16'(beam_epoch);
      flit[135:120] = 16'(stream_epoch);
      flit[143:136] = 8'(contributors);
      flit[151:144] = 8'(flags);
      flit[159:152] = 8'(hops);
      if (with_crc) flit[511:480] = crc();
      return flit;
    endfunction

    function logic [FlitWidth-1:0] payload(int row);
      logic [FlitWidth-1:0] flit;
      flit = '0;
      for (int lane = 0; lane < BeamLanes; lane++) begin
        flit[36*lane+:18] = 18'(re[row][lane]);
        flit[36*lane+18+:18] = 18'(im[row][lane]);
      end
      return flit;
    endfunction

    function logic [31:0] crc();
      logic [31:0] state;
      state = crc_bits(32'hFFFF_FFFF, header(0), 480);
      if (kind != 1) begin
        for (int row = 0; row < ChunkRows; row++) state = crc_bits(state, payload(row), FlitWidth);
      end
      return ~state;
    endfunction

    function void parse_header(logic [FlitWidth-1:0] flit);
      kind = int'(flit[7:0]);
      beam = int'(flit[15:8]);
      stream = int'(flit[23:16]);
      ts = longint'(flit[87:24]);
      log2n = int'(flit[95:88]);
      chunk = int'(flit[103:96]);
      beam_epoch = int'(flit[119:104]);
      stream_epoch = int'(flit[135:120]);
      contributors = int'(flit[143:136]);
      flags = int'(flit[151:144]);
      hops = int'(flit[159:152]);
    endfunction

    function void parse_payload(int row, logic [FlitWidth-1:0] flit);
      for (int lane = 0; lane < BeamLanes; lane++) begin
        re[row][lane] = int'($signed(flit[36*lane+:18]));
        im[row][lane] = int'($signed(flit[36*lane+18+:18]));
      end
      marks[row] = int'(flit[FlitWidth-1:TailRowLostBit]);
    endfunction

    function string name();
      return $sformatf("%s b%0d s%0d t%0d", kind == 1 ? "skip" : "data", beam, stream, ts);
    endfunction

    // Describe the first difference, or return an empty string
    function string differs(ring_packet other);
      if (kind != other.kind) return $sformatf("kind %0d, expected %0d", other.kind, kind);
      if (beam != other.beam || stream != other.stream || ts != other.ts)
        return $sformatf("flow or timestamp %s", other.name());
      if (log2n != other.log2n) return $sformatf("log2n %0d, expected %0d", other.log2n, log2n);
      if (chunk != other.chunk) return $sformatf("chunk %0d, expected %0d", other.chunk, chunk);
      if (beam_epoch != other.beam_epoch || stream_epoch != other.stream_epoch)
        return $sformatf(
            "epochs %0d/%0d, expected %0d/%0d",
            other.beam_epoch,
            other.stream_epoch,
            beam_epoch,
            stream_epoch
        );
      if (contributors != other.contributors)
        return $sformatf("contributors %0d, expected %0d", other.contributors, contributors);
      if (flags != other.flags) return $sformatf("flags 0x%02x, expected 0x%02x", other.flags, flags);
      if (hops != other.hops) return $sformatf("hops %0d, expected %0d", other.hops, hops);
      if (kind == 1) return "";
      foreach (re[r, i]) begin
        if (re[r][i] != other.re[r][i] || im[r][i] != other.im[r][i])
          return $sformatf(
              "row %0d lane %0d (%0d, %0d), expected (%0d, %0d)",
              r,
              i,
              other.re[r][i],
              other.im[r][i],
              re[r][i],
              im[r][i]
          );
      end
      foreach (marks[r]) begin
        if (marks[r] != other.marks[r])
          return $sformatf("row %0d bits 511:504 0x%02x, expected 0x%02x", r, other.marks[r],
                           marks[r]);
      end
      return "";
    endfunction
  endclass

  // One expected packet, with an alternative where a queue drop decides
  class expectation;
    ring_packet main;
    ring_packet alt;
    action_e    alt_action;
    action_e    action;
    longint     earliest;
  endclass

  // Local rows of one chunk of one stream, as the channel stage gave them
  class chunk_record;
    int channels;
    int flags;
    int re       [ChunkRows] [BeamLanes];
    int im       [ChunkRows] [BeamLanes];
    bit ded      [ChunkRows];

    function new();
      channels = 0;
      flags = 0;
      foreach (ded[r]) ded[r] = 0;
    endfunction
  endclass

  class ring_model;
    beam_sw_t     beams          [NumBeams];
    stream_sw_t   streams        [Streams];
    int           hop_limit;
    bit           tracking;
    longint       next_unit      [2] [Flows];
    chunk_record  chunks         [longint];
    expectation   link_expect    [2] [Flows] [$];
    expectation   tail_expect    [2] [Flows] [$];

    // expected counters, links by index and streams
    int           drops          [2] [NumDropCauses];
    int           generated      [2];
    int           skips          [2];
    int           flits          [2];
    int           tail_units     [2];
    int           blanks         [Streams];
    int           tag_misses     [Streams];
    int           saturations    [Streams];
    int           ded_reads;
    int           stage_ded_rows;
    bit           stage_lost     [longint];
    bit           receive_lost   [longint];
    bit           transmit_lost  [longint];
    int           overflow_taken [2];
    int           catch_ups      [2];
    bit           counting;

    function new();
      hop_limit = HopLimitDefault;
      tracking  = 0;
      ded_reads = 0;
      stage_ded_rows = 0;
      counting  = 1;
      foreach (drops[k, c]) drops[k][c] = 0;
      foreach (generated[k]) begin
        generated[k] = 0;
        skips[k] = 0;
        flits[k] = 0;
        tail_units[k] = 0;
        overflow_taken[k] = 0;
        catch_ups[k] = 0;
      end
      foreach (blanks[s]) begin
        blanks[s] = 0;
        tag_misses[s] = 0;
        saturations[s] = 0;
      end
    endfunction

    function beam_cfg_t beam_at(int beam, longint t);
      if (beams[beam].pending && t >= longint'(beams[beam].at)) return beams[beam].next;
      return beams[beam].cur;
    endfunction

    function stream_cfg_t stream_at(int stream, longint t);
      if (streams[stream].pending && t >= longint'(streams[stream].at)) return streams[stream].next;
      return streams[stream].cur;
    endfunction

    function bit member(int engine, int beam, longint t);
      beam_cfg_t cfg = beam_at(beam, t);
      return cfg.role != RoleOff && int'(cfg.dir) == engine;
    endfunction

    function longint ready(longint t);
      return t + ReadyOffset;
    endfunction

    function int chunk_of(longint t, int log2n);
      longint length = longint'(1) << log2n;
      if (log2n <= 8) return 0;
      return int'((t % length) / ChunkSamples);
    endfunction

    // Record one kept channel given to the ring at count q
    function void channel(int stream, longint frame, int log2n, int index, int re, int im,
                          int flags);
      longint      t;
      int          row;
      int          lane;
      chunk_record rec;
      if (log2n <= 8) begin
        t   = frame - frame % ChunkSamples;
        row = 16 * int'((frame % ChunkSamples) / 256) + index / BeamLanes;
      end else begin
        t   = frame + ChunkSamples * (index / ChunkChannels);
        row = (index % ChunkChannels) / BeamLanes;
      end
      lane = index % BeamLanes;
      if (!chunks.exists(t * 8 + stream)) chunks[t*8+stream] = new();
      rec = chunks[t*8+stream];
      rec.channels++;
      rec.flags |= flags;
      rec.re[row][lane] = re;
      rec.im[row][lane] = im;
    endfunction

    // Mark rows as written with a double-bit error in both copies
    function void corrupt_row(int stream, longint t, int row);
      if (!chunks.exists(t * 8 + stream)) chunks[t*8+stream] = new();
      chunks[t*8+stream].ded[row] = 1;
    endfunction

    function bit local_present(int stream, longint t);
      stream_cfg_t cfg = stream_at(stream, t);
      if (!cfg.enable || !chunks.exists(t * 8 + stream)) return 0;
      return chunks[t*8+stream].channels == ChunkChannels && chunks[t*8+stream].flags == 0;
    endfunction

    // Weight one local value and add it to the sum, clipped to 18 bits. A
    // method keeps the lane loop of add_local small, because Verilator
    // unrolls it.
    function bit add_lane(ring_packet out, int row, int lane, int re, int im,
                          logic [31:0] theta);
      longint sine;
      longint cosine;
      longint product_re;
      longint product_im;
      bit     clipped;
      clipped = 0;
      sin_cos(theta, sine, cosine);
      product_re = longint'(re) * cosine - longint'(im) * sine;
      product_im = longint'(re) * sine + longint'(im) * cosine;
      out.re[row][lane] = int'(clip18(longint'(out.re[row][lane]) + ((product_re + 2048) >>> 12),
                                      clipped));
      out.im[row][lane] = int'(clip18(longint'(out.im[row][lane]) + ((product_im + 2048) >>> 12),
                                      clipped));
      return clipped;
    endfunction

    // Add the weighted local rows to up, as one engine reads them
    function void add_local(int beam, int stream, longint t, ring_packet out);
      beam_cfg_t   cfg;
      stream_cfg_t scfg;
      chunk_record rec;
      logic [31:0] step;
      logic [31:0] theta;
      int          channel_index;
      int          j;
      bit          clipped;
      bit          any_blank;
      bit          any_clip;

      cfg = beam_at(beam, t);
      scfg = stream_at(stream, t);
      rec = chunks[t*8+stream];
      step = cfg.phase_step[stream] << (13 - int'(scfg.log2n));
      j = chunk_of(t, int'(scfg.log2n));
      any_blank = 0;
      any_clip = 0;
      for (int row = 0; row < ChunkRows; row++) begin
        if (rec.ded[row]) begin
          any_blank = 1;
          if (counting) begin
            blanks[stream]++;
            ded_reads++;
          end
          continue;
        end
        clipped = 0;
        for (int lane = 0; lane < BeamLanes; lane++) begin
          if (scfg.log2n <= 8) channel_index = BeamLanes * (row % 16) + lane;
          else channel_index = ChunkChannels * j + BeamLanes * row + lane;
          theta = cfg.phase[stream] + 32'(channel_index) * step;
          if (add_lane(out, row, lane, rec.re[row][lane], rec.im[row][lane], theta)) clipped = 1;
        end
        if (clipped) begin
          any_clip = 1;
          if (counting) saturations[stream]++;
        end
      end
      if (any_blank) out.flags |= 1 << 4;
      if (any_clip) out.flags |= 1 << RingFlagSaturated;
    endfunction

    function ring_packet local_header(int beam, int stream, longint t);
      ring_packet  p = new();
      beam_cfg_t   cfg = beam_at(beam, t);
      stream_cfg_t scfg = stream_at(stream, t);
      p.beam = beam;
      p.stream = stream;
      p.ts = t;
      p.log2n = int'(scfg.log2n);
      p.chunk = chunk_of(t, int'(scfg.log2n));
      p.beam_epoch = int'(cfg.epoch);
      p.stream_epoch = int'(scfg.epoch);
      return p;
    endfunction

    function ring_packet make_generated(int beam, int stream, longint t);
      ring_packet p = local_header(beam, stream, t);
      if (local_present(stream, t)) begin
        p.contributors = 1;
        add_local(beam, stream, t, p);
      end else begin
        p.flags = 1 << RingFlagBlank;
      end
      return p;
    endfunction

    function ring_packet make_skip(int beam, int stream, longint t);
      ring_packet p = local_header(beam, stream, t);
      p.kind  = 1;
      p.flags = 1 << RingFlagSkip;
      return p;
    endfunction

    // Accepted data packet, combined or forwarded
    function ring_packet make_accepted(ring_packet up);
      ring_packet p = up.clone();
      p.hops = up.hops + 1;
      if (up.kind == 1) return p;
      if (received_lost(up)) p.flags |= 1 << RingFlagRamError;
      if (local_present(up.stream, up.ts)) begin
        p.contributors = up.contributors + 1;
        add_local(up.beam, up.stream, up.ts, p);
      end else begin
        p.flags |= 1 << RingFlagBlank;
      end
      return p;
    endfunction

    // Mark the received rows of one packet as read with a double-bit error in
    // the check bits alone, so that the payload is intact
    function void lose_receive(int beam, int stream, longint t);
      receive_lost[(t*NumBeams+beam)*8+stream] = 1;
    endfunction

    // Mark the header flit of one packet as read from the transmit queue with
    // a double-bit error in the check bits alone
    function void lose_transmit(int beam, int stream, longint t);
      transmit_lost[(t*NumBeams+beam)*8+stream] = 1;
    endfunction

    function bit received_lost(ring_packet p);
      return receive_lost.exists((p.ts * NumBeams + p.beam) * 8 + p.stream);
    endfunction

    // Mark the staging rows of one unit as read back with a double-bit error
    function void lose_stage(int beam, int stream, longint t);
      stage_lost[(t*NumBeams+beam)*8+stream] = 1;
    endfunction

    // Send lost staging rows as zeros. A link packet carries the RAM error
    // flag, and a tail row is marked with the lost-row bit instead, because
    // its header has left before the row is read.
    function void drop_stage_rows(ring_packet p, bit tail);
      if (p.kind == 1 || !stage_lost.exists((p.ts * NumBeams + p.beam) * 8 + p.stream)) return;
      foreach (p.re[r, i]) begin
        p.re[r][i] = 0;
        p.im[r][i] = 0;
      end
      if (tail) begin
        foreach (p.marks[r]) p.marks[r] = 1;
      end else begin
        p.flags |= 1 << RingFlagRamError;
      end
      if (counting) stage_ded_rows += ChunkRows;
    endfunction

    // Queue a packet on the link or the tail output of one engine
    function void emit(int engine, ring_packet p, action_e action, longint now,
                       ring_packet alt = null, action_e alt_action = ActSkip);
      expectation item = new();
      beam_cfg_t  cfg = beam_at(p.beam, p.ts);
      int         flow = p.beam * Streams + p.stream;
      item.main = p;
      item.alt = alt;
      item.alt_action = alt_action;
      item.action = action;
      item.earliest = now;
      // A tail counts its own units as generated and skipped on its link
      if (action == ActGenerate) generated[engine]++;
      if (action == ActSkip) skips[engine]++;
      if (action != ActForward || cfg.role != RoleOff) begin
        if (cfg.role == RoleTail && int'(cfg.dir) == engine) begin
          drop_stage_rows(p, 1);
          tail_expect[engine][flow].push_back(item);
          tail_units[engine]++;
          return;
        end
      end
      drop_stage_rows(p, 0);
      link_expect[engine][flow].push_back(item);
      flits[engine] += p.flit_count();
    endfunction

    // Stop tracking until the next lock
    function void relock();
      tracking = 0;
    endfunction

    function void lock(longint now);
      longint first;
      // Start at unit 0 when no unit is ready yet
      if (now < ReadyOffset) first = 0;
      else first = ((now - ReadyOffset) / ChunkSamples + 1) * ChunkSamples;
      tracking = 1;
      foreach (next_unit[e, f]) next_unit[e][f] = first;
    endfunction

    // Scan every flow for units that are due
    function void step(longint now);
      beam_cfg_t cfg;
      longint    t;
      if (!tracking) return;
      for (int engine = 0; engine < 2; engine++) begin
        for (int flow = 0; flow < Flows; flow++) begin
          forever begin
            t = next_unit[engine][flow];
            cfg = beam_at(flow / Streams, t);
            if (!member(engine, flow / Streams, t)) begin
              if (now < ready(t)) break;
            end else if (cfg.role == RoleHead) begin
              if (now < ready(t) + longint'(cfg.launch_delay)) break;
              emit(engine, make_generated(flow / Streams, flow % Streams, t), ActGenerate, now);
            end else begin
              if (now < ready(t) + longint'(cfg.deadline)) break;
              emit(engine, make_generated(flow / Streams, flow % Streams, t), ActGenerate, now);
            end
            next_unit[engine][flow] = t + ChunkSamples;
          end
        end
      end
    endfunction

    // A packet has arrived whole on link input, maybe with a bad CRC. With
    // may_overflow set, the receive queue may have dropped it, and the
    // observed output picks the branch. With overflow_generates clear, the
    // next packet of the flow then arrives before the deadline and skips the
    // unit. With it set, the unit is the first of the next catch-up and is
    // generated.
    function void receive(int link, ring_packet up, bit crc_bad, longint now, bit may_overflow,
                          bit overflow_generates);
      int          engine = 1 - link;
      int          flow = up.beam * Streams + up.stream;
      beam_cfg_t   cfg;
      stream_cfg_t scfg;
      bit          first;
      longint      t;

      if (crc_bad) begin
        drops[link][DropCrc]++;
        return;
      end
      if (up.hops >= hop_limit) begin
        drops[link][DropHops]++;
        return;
      end
      if (up.kind > 1 || up.beam >= NumBeams || up.stream >= Streams || up.ts % ChunkSamples != 0)
      begin
        drops[link][DropMismatch]++;
        return;
      end
      if (tracking && now >= ready(up.ts) + BuildLimit) begin
        drops[link][DropLate]++;
        return;
      end
      cfg = beam_at(up.beam, up.ts);
      if (cfg.role == RoleOff) begin
        ring_packet copy = up.clone();
        copy.hops = up.hops + 1;
        if (up.kind == 0 && received_lost(up)) copy.flags |= 1 << RingFlagRamError;
        emit(engine, copy, ActForward, now);
        return;
      end
      if (!((cfg.role == RoleMiddle || cfg.role == RoleTail) && int'(cfg.dir) == engine)) begin
        drops[link][DropMismatch]++;
        return;
      end
      // No unit is ready before the lock
      if (!tracking) begin
        drops[link][DropEarly]++;
        return;
      end
      if (up.ts < next_unit[engine][flow]) begin
        drops[link][DropLate]++;
        return;
      end
      if (now < ready(up.ts)) begin
        drops[link][DropEarly]++;
        return;
      end
      scfg = stream_at(up.stream, up.ts);
      if (up.beam_epoch != int'(cfg.epoch) || up.stream_epoch != int'(scfg.epoch) ||
          up.log2n != int'(scfg.log2n) || up.chunk != chunk_of(up.ts, int'(scfg.log2n))) begin
        drops[link][DropMismatch]++;
        return;
      end

      // Catch up on the units lost upstream
      first = 1;
      for (t = next_unit[engine][flow]; t < up.ts; t += ChunkSamples) begin
        if (!member(engine, up.beam, t)) continue;
        if (first) begin
          emit(engine, make_generated(up.beam, up.stream, t), ActGenerate, now);
          catch_ups[engine]++;
        end else begin
          emit(engine, make_skip(up.beam, up.stream, t), ActSkip, now);
        end
        first = 0;
      end
      next_unit[engine][flow] = up.ts + ChunkSamples;

      if (may_overflow) begin
        ring_packet alt;
        if (overflow_generates) begin
          alt = make_generated(up.beam, up.stream, up.ts);
          emit(engine, make_accepted(up), ActCombine, now, alt, ActGenerate);
        end else begin
          alt = make_skip(up.beam, up.stream, up.ts);
          emit(engine, make_accepted(up), ActCombine, now, alt);
        end
      end else begin
        emit(engine, make_accepted(up), ActCombine, now);
      end
    endfunction
  endclass
