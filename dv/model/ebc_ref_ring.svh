// Beam and ring model

// Skew rows of the build under test, which the harness sets before a test starts
class ebc_ref_build;
  static int unsigned skew_rows = 1024;
endclass

// Largest launch delay and deadline, min(15,000, 16 SkewRows - 2,740,
// 6 Nmax - 2,228), from the ring specification (Limits)
function automatic int unsigned ebc_ref_delay_limit(int unsigned max_log2n);
  longint limit;
  longint skew_rows;
  skew_rows = longint'(ebc_ref_build::skew_rows);
  limit = 15000;
  if (16 * skew_rows - 2740 < limit) limit = 16 * skew_rows - 2740;
  if (6 * (longint'(1) << max_log2n) - 2228 < limit) limit = 6 * (longint'(1) << max_log2n) - 2228;
  return int'(limit);
endfunction

// DEADLINE after reset, 12,000 or the limit if that is lower
function automatic int unsigned ebc_ref_deadline_reset(int unsigned max_log2n);
  int unsigned limit;
  limit = ebc_ref_delay_limit(max_log2n);
  return limit < 12000 ? limit : 12000;
endfunction

// Beam weights, requantization and the link CRC
class ebc_ref_ring_math;
  static int sine[1024];
  static bit built = 1'b0;

  static function longint rnd(longint value, int unsigned k);
    if (k == 0) return value;
    return (value + (64'sd1 <<< (k - 1))) >>> k;
  endfunction

  static function longint sat(longint value, int unsigned width, output bit hit);
    longint limit;
    limit = (64'sd1 <<< (width - 1)) - 1;
    hit   = 1'b0;
    if (value > limit) begin
      hit = 1'b1;
      return limit;
    end
    if (value < -limit) begin
      hit = 1'b1;
      return -limit;
    end
    return value;
  endfunction

  // Quarter-wave table of the rotator, rounded half away from zero
  static function void build();
    if (built) return;
    for (int i = 0; i < 1024; i++) begin
      real value;
      value = 131071.0 * $sin(2.0 * 3.14159265358979323846 * (real'(i) + 0.5) / 4096.0);
      sine[i] = value >= 0.0 ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
    end
    built = 1'b1;
  endfunction

  static function void sincos(bit [11:0] address, output longint s, output longint c);
    int unsigned i;
    build();
    i = address[9:0];
    case (address[11:10])
      2'd0: begin
        s = sine[i];
        c = sine[1023-i];
      end
      2'd1: begin
        s = sine[1023-i];
        c = -sine[i];
      end
      2'd2: begin
        s = -sine[i];
        c = -sine[1023-i];
      end
      default: begin
        s = -sine[1023-i];
        c = sine[i];
      end
    endcase
  endfunction

  // Weighted channel, rounded by 12 bits
  static function void weigh(int x_re, int x_im, bit [31:0] theta, output longint l_re,
                             output longint l_im);
    longint s, c;
    sincos(theta[31:20], s, c);
    l_re = rnd(longint'(x_re) * c - longint'(x_im) * s, ebc_pkg::BeamShift);
    l_im = rnd(longint'(x_re) * s + longint'(x_im) * c, ebc_pkg::BeamShift);
  endfunction

  // Reflected CRC-32, one bit at a time from bit 0
  static function bit [31:0] crc_bits(bit [31:0] state, bit [511:0] data, int unsigned bits);
    for (int unsigned i = 0; i < bits; i++) begin
      bit feedback;
      feedback = state[0] ^ data[i];
      state = state >> 1;
      if (feedback) state ^= 32'hEDB8_8320;
    end
    return state;
  endfunction

  // The check value of the standard, over the nine ASCII digits
  static function bit crc_self_test();
    bit [31:0] state;
    bit [511:0] word;
    state = 32'hFFFF_FFFF;
    word  = '0;
    for (int i = 0; i < 9; i++) word[8*i+:8] = 8'h31 + 8'(i);
    state = crc_bits(state, word, 72);
    return ~state == 32'hCBF4_3926;
  endfunction
endclass

// Ring packet as a node sends it
class ebc_ref_ring_packet;
  int unsigned kind;
  int unsigned beam;
  int unsigned stream;
  longint unsigned timestamp;
  int unsigned log2n;
  int unsigned chunk;
  int unsigned beam_epoch;
  int unsigned stream_epoch;
  int unsigned contributors;
  int unsigned flags;
  int unsigned hops;
  int re[ebc_pkg::ChunkChannels];
  int im[ebc_pkg::ChunkChannels];
  ebc_ref_part_t parts[$];
  bit [511:0] flits[$];

  // Where and when the model decided it
  int unsigned source_node;
  string action;

  function ebc_ref_ring_packet copy();
    ebc_ref_ring_packet other;
    other = new();
    other.kind = kind;
    other.beam = beam;
    other.stream = stream;
    other.timestamp = timestamp;
    other.log2n = log2n;
    other.chunk = chunk;
    other.beam_epoch = beam_epoch;
    other.stream_epoch = stream_epoch;
    other.contributors = contributors;
    other.flags = flags;
    other.hops = hops;
    other.re = re;
    other.im = im;
    foreach (parts[i]) other.parts.push_back(parts[i]);
    return other;
  endfunction

  function int unsigned length();
    return kind == 1 ? 1 : ebc_pkg::RingPacketFlits;
  endfunction

  // Build the flits and the CRC
  function void seal();
    ebc_pkg::ring_hdr_t header;
    bit [31:0] state;
    flits.delete();
    header = '0;
    header.kind = kind[7:0];
    header.beam = beam[7:0];
    header.stream = stream[7:0];
    header.timestamp = timestamp;
    header.log2n = log2n[7:0];
    header.chunk = chunk[7:0];
    header.beam_epoch = beam_epoch[15:0];
    header.stream_epoch = stream_epoch[15:0];
    header.contributors = contributors[7:0];
    header.flags = flags[7:0];
    header.hops = hops[7:0];
    state = ebc_ref_ring_math::crc_bits(32'hFFFF_FFFF, header, 480);
    flits.push_back(header);
    if (kind != 1) begin
      for (int r = 0; r < ebc_pkg::ChunkRows; r++) begin
        bit [511:0] flit;
        flit = '0;
        for (int i = 0; i < ebc_pkg::BeamLanes; i++) begin
          flit[36*i+:18] = 18'(re[14*r+i]);
          flit[36*i+18+:18] = 18'(im[14*r+i]);
        end
        state = ebc_ref_ring_math::crc_bits(state, flit, 512);
        flits.push_back(flit);
      end
    end
    flits[0][511:480] = ~state;
  endfunction

  function string sprint();
    return $sformatf(
        "%s beam %0d stream %0d ts %0d log2n %0d chunk %0d epochs 0x%04h/0x%04h contrib %0d flags 0x%02h hops %0d (%s at node %0d)",
        kind == 1 ? "skip" : "data", beam, stream, timestamp, log2n, chunk, beam_epoch,
        stream_epoch, contributors, flags, hops, action, source_node);
  endfunction

  // Bit-exact comparison with the flits seen on a link
  function bit compare(bit [511:0] seen[$], output string why);
    ebc_pkg::ring_hdr_t e, s;
    why = "";
    if (seen.size() != flits.size()) begin
      why = $sformatf("%0d flits, seen %0d", flits.size(), seen.size());
      return 1'b0;
    end
    e = flits[0];
    s = seen[0];
    if (e != s) begin
      if (e.kind != s.kind) why = $sformatf("kind %0d, seen %0d", e.kind, s.kind);
      else if (e.log2n != s.log2n) why = $sformatf("log2n %0d, seen %0d", e.log2n, s.log2n);
      else if (e.chunk != s.chunk) why = $sformatf("chunk %0d, seen %0d", e.chunk, s.chunk);
      else if (e.beam_epoch != s.beam_epoch)
        why = $sformatf("beam epoch 0x%04h, seen 0x%04h", e.beam_epoch, s.beam_epoch);
      else if (e.stream_epoch != s.stream_epoch)
        why = $sformatf("stream epoch 0x%04h, seen 0x%04h", e.stream_epoch, s.stream_epoch);
      else if (e.contributors != s.contributors)
        why = $sformatf("contributors %0d, seen %0d", e.contributors, s.contributors);
      else if (e.flags != s.flags) why = $sformatf("flags 0x%02h, seen 0x%02h", e.flags, s.flags);
      else if (e.hops != s.hops) why = $sformatf("hops %0d, seen %0d", e.hops, s.hops);
      else if (e.reserved != s.reserved) why = "reserved header bits are not zero";
      else if (e.crc != s.crc) why = $sformatf("CRC 0x%08h, seen 0x%08h", e.crc, s.crc);
      else why = "header differs";
      why = {"header ", why};
      return 1'b0;
    end
    for (int f = 1; f < flits.size(); f++) begin
      if (flits[f] != seen[f]) begin
        for (int i = 0; i < ebc_pkg::BeamLanes; i++) begin
          if (flits[f][36*i+:36] != seen[f][36*i+:36]) begin
            why = $sformatf("row %0d lane %0d (channel %0d): expected (%0d, %0d), seen (%0d, %0d)",
                            f - 1, i, 14 * (f - 1) + i, $signed(flits[f][36*i+:18]),
                            $signed(flits[f][36*i+18+:18]), $signed(seen[f][36*i+:18]),
                            $signed(seen[f][36*i+18+:18]));
            return 1'b0;
          end
        end
        why = $sformatf("row %0d reserved bits 0x%02h", f - 1, seen[f][511:504]);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction
endclass

// A setting that applies from a count on
class ebc_ref_beam_setting;
  longint unsigned at;
  ebc_pkg::beam_cfg_t cfg;
endclass

class ebc_ref_stream_setting;
  longint unsigned at;
  bit enable;
  int unsigned epoch;
  int unsigned log2n;
endclass

// A window of injected skew-buffer errors, in time-base counts
class ebc_ref_injection;
  longint unsigned on_count;
  longint unsigned off_count;
endclass

// Ring state of one node: both direction engines and the tail output
class ebc_ref_ring_node;
  int unsigned node;
  int unsigned num_streams;
  int unsigned max_log2n;
  longint unsigned nmax;
  int unsigned hop_limit = ebc_pkg::HopLimitDefault;

  // Estimated time-base count at which row r of unit t is written to the skew buffer
  longint unsigned write_lag = 220;
  longint unsigned write_margin = 100;

  ebc_ref_beam_setting beam_settings[ebc_pkg::NumBeams][$];
  ebc_ref_stream_setting stream_settings[4][$];
  ebc_ref_injection injections[$];
  ebc_ref_packet chunks[4][longint unsigned];

  bit locked = 1'b0;
  bit in_reset = 1'b0;
  longint unsigned lock_count;
  longint unsigned next[2][ebc_pkg::NumFlows];
  bit by_deadline[2][ebc_pkg::NumFlows][longint unsigned];

  // Predicted outputs: ring packets by output direction and flow, beam packets by flow
  ebc_ref_ring_packet sent[2][ebc_pkg::NumFlows][$];
  ebc_ref_packet beam_out[ebc_pkg::NumFlows][$];

  // Predicted counters, by direction of travel
  longint unsigned drops[2][ebc_pkg::NumDropCauses];
  longint unsigned skips_sent[2];
  longint unsigned generated[2];
  longint unsigned flits_sent[2];
  longint unsigned blanks[4];
  longint unsigned tag_misses[4];
  longint unsigned beam_sats[4];
  longint unsigned data_units = 0;

  // Units sent without local data by stream, and the least margin of an accepted packet to its deadline
  longint unsigned missing_units[4];
  longint unsigned deadline_slack = '1;
  int unsigned combined_log2n[ebc_pkg::NumFlows][int unsigned];

  int unsigned errors = 0;
  int unsigned ambiguous = 0;

  // Units from claim_from to claim_to are checked against the contributors they
  // claim, so the model predicts none of them. Tail predictions at or after
  // claim_to wait while their flow is held.
  longint unsigned claim_from = '1;
  longint unsigned claim_to = '1;
  bit beam_held[ebc_pkg::NumFlows];
  ebc_ref_packet beam_waiting[ebc_pkg::NumFlows][$];

  // Tail units that may lose staging rows to an injected error wait here for
  // the test, which finds the lost rows in the beam packet
  bit lossy[ebc_pkg::NumFlows][longint unsigned];
  ebc_ref_ring_packet tail_lossy[ebc_pkg::NumFlows][$];

  // Drops of packets whose unit is at or after claim_to
  longint unsigned drops_after_claims = 0;

  function new(int unsigned node, int unsigned num_streams, int unsigned max_log2n);
    ebc_pkg::beam_cfg_t off;
    this.node = node;
    this.num_streams = num_streams;
    this.max_log2n = max_log2n;
    nmax = longint'(1) << max_log2n;
    off = '0;
    off.deadline = 16'(ebc_ref_deadline_reset(max_log2n));
    for (int b = 0; b < ebc_pkg::NumBeams; b++) set_beam(b, 0, off);
    for (int s = 0; s < 4; s++) set_stream(s, 0, 1'b0, 0, max_log2n);
    foreach (drops[d, c]) drops[d][c] = 0;
    for (int d = 0; d < 2; d++) begin
      skips_sent[d] = 0;
      generated[d] = 0;
      flits_sent[d] = 0;
    end
    for (int s = 0; s < 4; s++) begin
      blanks[s] = 0;
      tag_misses[s] = 0;
      beam_sats[s] = 0;
      missing_units[s] = 0;
    end
  endfunction

  local function void fail(string message);
    errors++;
    $display("ERROR ebc_ref ring node %0d: %s", node, message);
  endfunction

  // A row write that the testbench cannot time exactly stops the comparison
  local function void unclear(string message);
    ambiguous++;
    errors++;
    $display("ERROR ebc_ref ring node %0d: timing too close to call, %s", node, message);
  endfunction

  // Start over as after a core reset. Predicted packets not yet on the wire are lost.
  function void reset();
    ebc_pkg::beam_cfg_t off;
    in_reset = 1'b1;
    locked = 1'b0;
    hop_limit = ebc_pkg::HopLimitDefault;
    off = '0;
    off.deadline = 16'(ebc_ref_deadline_reset(max_log2n));
    for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
      beam_settings[b].delete();
      set_beam(b, 0, off);
    end
    for (int s = 0; s < 4; s++) begin
      stream_settings[s].delete();
      set_stream(s, 0, 1'b0, 0, max_log2n);
      chunks[s].delete();
      missing_units[s] = 0;
      blanks[s] = 0;
      tag_misses[s] = 0;
      beam_sats[s] = 0;
    end
    injections.delete();
    foreach (drops[d, c]) drops[d][c] = 0;
    for (int d = 0; d < 2; d++) begin
      skips_sent[d] = 0;
      generated[d] = 0;
      flits_sent[d] = 0;
      for (int f = 0; f < ebc_pkg::NumFlows; f++) begin
        by_deadline[d][f].delete();
        sent[d][f].delete();
      end
    end
    for (int f = 0; f < ebc_pkg::NumFlows; f++) begin
      beam_out[f].delete();
      combined_log2n[f].delete();
      lossy[f].delete();
      tail_lossy[f].delete();
    end
    data_units = 0;
    drops_after_claims = 0;
  endfunction

  // Settings from count at on, kept in count order
  function void set_beam(int unsigned beam, longint unsigned at, ebc_pkg::beam_cfg_t cfg);
    ebc_ref_beam_setting entry;
    int position;
    entry = new();
    entry.at = at;
    entry.cfg = cfg;
    position = beam_settings[beam].size();
    while (position > 0 && beam_settings[beam][position-1].at > at) position--;
    beam_settings[beam].insert(position, entry);
  endfunction

  function void set_stream(int unsigned stream, longint unsigned at, bit enable,
                           int unsigned epoch, int unsigned log2n);
    ebc_ref_stream_setting entry;
    int position;
    entry = new();
    entry.at = at;
    entry.enable = enable;
    entry.epoch = epoch;
    entry.log2n = log2n;
    position = stream_settings[stream].size();
    while (position > 0 && stream_settings[stream][position-1].at > at) position--;
    stream_settings[stream].insert(position, entry);
  endfunction

  // A stop keeps the epoch and length of the running bank
  function void stop_stream(int unsigned stream, longint unsigned at);
    ebc_ref_stream_setting last;
    last = stream_at(stream, at);
    set_stream(stream, at, 1'b0, last.epoch, last.log2n);
  endfunction

  function ebc_pkg::beam_cfg_t beam_at(int unsigned beam, longint unsigned t);
    ebc_pkg::beam_cfg_t cfg;
    cfg = beam_settings[beam][0].cfg;
    foreach (beam_settings[beam][i]) if (beam_settings[beam][i].at <= t) cfg = beam_settings[beam][i].cfg;
    return cfg;
  endfunction

  function ebc_ref_stream_setting stream_at(int unsigned stream, longint unsigned t);
    ebc_ref_stream_setting entry;
    entry = stream_settings[stream][0];
    foreach (stream_settings[stream][i])
      if (stream_settings[stream][i].at <= t) entry = stream_settings[stream][i];
    return entry;
  endfunction

  // Longest launch delay or deadline of any setting
  function longint unsigned longest_wait();
    longint unsigned longest;
    longest = 0;
    for (int b = 0; b < ebc_pkg::NumBeams; b++) begin
      foreach (beam_settings[b][i]) begin
        if (beam_settings[b][i].cfg.role == ebc_pkg::RoleOff) continue;
        if (beam_settings[b][i].cfg.deadline > longest) longest = beam_settings[b][i].cfg.deadline;
        if (beam_settings[b][i].cfg.launch_delay > longest)
          longest = beam_settings[b][i].cfg.launch_delay;
      end
    end
    return longest;
  endfunction

  function void add_injection(longint unsigned on_count);
    ebc_ref_injection window;
    window = new();
    window.on_count = on_count;
    window.off_count = '1;
    injections.push_back(window);
  endfunction

  function void end_injection(longint unsigned off_count);
    if (injections.size() > 0) injections[$].off_count = off_count;
  endfunction

  // Local chunks from the channel stage
  function void take_chunk(ebc_ref_packet chunk);
    if (chunk.kind != int'(ebc_pkg::PktAntenna) || chunk.stream >= 4) return;
    chunks[chunk.stream][chunk.timestamp] = chunk;
  endfunction

  function int unsigned combined(int unsigned flow, int unsigned log2n);
    return combined_log2n[flow].exists(log2n) ? combined_log2n[flow][log2n] : 0;
  endfunction

  function longint unsigned ready(longint unsigned t);
    return t + 2 * nmax + ebc_pkg::RingReadyMargin;
  endfunction

  function bit member(int unsigned d, ebc_pkg::beam_cfg_t cfg);
    return cfg.role != ebc_pkg::RoleOff && int'(cfg.dir) == d;
  endfunction

  // Flow state starts at the first unit that is not ready at the lock
  function void lock(longint unsigned count);
    longint unsigned first;
    first = count >= 2 * nmax + ebc_pkg::RingReadyMargin ?
        ((count - 2 * nmax - ebc_pkg::RingReadyMargin) / 512 + 1) * 512 : 0;
    locked = 1'b1;
    lock_count = count;
    foreach (next[d, f]) next[d][f] = first;
  endfunction

  // Local chunk of a unit, null when the contribution is missing
  function ebc_ref_packet local_chunk(int unsigned stream, longint unsigned t);
    ebc_ref_stream_setting setting;
    setting = stream_at(stream, t);
    if (!setting.enable || !chunks[stream].exists(t)) return null;
    if (chunks[stream][t].flags != 0) return null;
    return chunks[stream][t];
  endfunction

  // Rows of a unit written while the skew buffer had errors injected. A window
  // that is still open has an off count of all ones.
  local function bit [31:0] hit_rows(int unsigned stream, longint unsigned t);
    bit [31:0] rows;
    rows = '0;
    for (int r = 0; r < ebc_pkg::ChunkRows; r++) begin
      longint unsigned written;
      written = t + 16 * r + 2 * nmax + write_lag;
      foreach (injections[i]) begin
        longint unsigned on_count, off_count;
        on_count  = injections[i].on_count;
        off_count = injections[i].off_count;
        if (written + write_margin < on_count) continue;
        if (off_count != '1 && written > off_count + write_margin) continue;
        if (written >= on_count + write_margin &&
            (off_count == '1 || written + write_margin <= off_count))
          rows[r] = 1'b1;
        else
          unclear($sformatf("row %0d of stream %0d unit %0d is written next to an injection edge",
                            r, stream, t));
      end
    end
    return rows;
  endfunction

  // Header of a unit decided here
  local function ebc_ref_ring_packet unit_header(int unsigned beam, int unsigned stream,
                                                 longint unsigned t, int unsigned kind);
    ebc_ref_ring_packet packet;
    ebc_ref_stream_setting setting;
    ebc_pkg::beam_cfg_t cfg;
    longint unsigned n;
    setting = stream_at(stream, t);
    cfg = beam_at(beam, t);
    n = longint'(1) << setting.log2n;
    packet = new();
    packet.kind = kind;
    packet.beam = beam;
    packet.stream = stream;
    packet.timestamp = t;
    packet.log2n = setting.log2n;
    packet.chunk = n >= 512 ? int'((t % n) / 512) : 0;
    packet.beam_epoch = cfg.epoch;
    packet.stream_epoch = setting.epoch;
    packet.contributors = 0;
    packet.flags = 0;
    packet.hops = 0;
    packet.source_node = node;
    for (int c = 0; c < ebc_pkg::ChunkChannels; c++) begin
      packet.re[c] = 0;
      packet.im[c] = 0;
    end
    return packet;
  endfunction

  // Add the local contribution to a partial sum, row by row
  local function void add_local(ebc_ref_ring_packet packet, ebc_ref_packet chunk,
                                ebc_pkg::beam_cfg_t cfg);
    bit [31:0] rows;
    bit [31:0] step;
    int unsigned m;
    int unsigned s;
    bit any_sat;
    s = packet.stream;
    m = packet.log2n;
    step = cfg.phase_step[s] << (13 - m);
    rows = hit_rows(s, packet.timestamp);
    any_sat = 1'b0;
    for (int r = 0; r < ebc_pkg::ChunkRows; r++) begin
      bit row_sat;
      if (rows[r]) begin
        blanks[s]++;
        packet.flags |= 1 << 4;
        continue;
      end
      row_sat = 1'b0;
      for (int i = 0; i < ebc_pkg::BeamLanes; i++) begin
        int unsigned c;
        bit [31:0] theta;
        bit [15:0] x;
        longint l_re, l_im;
        bit hit;
        c = m >= 9 ? 448 * packet.chunk + 14 * r + i : 14 * (r % 16) + i;
        theta = cfg.phase[s] + 32'(c) * step;
        x = chunk.local_c8[14*r+i];
        ebc_ref_ring_math::weigh($signed(x[7:0]), $signed(x[15:8]), theta, l_re, l_im);
        packet.re[14*r+i] = int'(ebc_ref_ring_math::sat(packet.re[14*r+i] + l_re, 18, hit));
        row_sat |= hit;
        packet.im[14*r+i] = int'(ebc_ref_ring_math::sat(packet.im[14*r+i] + l_im, 18, hit));
        row_sat |= hit;
      end
      if (row_sat) begin
        beam_sats[s]++;
        any_sat = 1'b1;
      end
    end
    if (any_sat) packet.flags |= 1 << ebc_pkg::RingFlagSaturated;
  endfunction

  local function ebc_ref_part_t part(ebc_ref_ring_packet packet);
    ebc_ref_part_t entry;
    entry.node = node;
    entry.timestamp = packet.timestamp;
    entry.beam_epoch = packet.beam_epoch;
    entry.stream_epoch = packet.stream_epoch;
    return entry;
  endfunction

  // Generate a unit from the local contribution alone
  local function void generate_unit(int unsigned d, int unsigned beam, int unsigned stream,
                                    longint unsigned t, string why);
    ebc_ref_ring_packet packet;
    ebc_ref_packet chunk;
    packet = unit_header(beam, stream, t, 0);
    chunk = local_chunk(stream, t);
    if (chunk == null) begin
      packet.flags = 1 << ebc_pkg::RingFlagBlank;
      packet.action = {why, ", local missing"};
      missing_units[stream]++;
    end else begin
      add_local(packet, chunk, beam_at(beam, t));
      packet.contributors = 1;
      packet.parts.push_back(part(packet));
      packet.action = why;
    end
    generated[d]++;
    deliver(d, packet);
  endfunction

  local function void skip_unit(int unsigned d, int unsigned beam, int unsigned stream,
                                longint unsigned t);
    ebc_ref_ring_packet packet;
    packet = unit_header(beam, stream, t, 1);
    packet.flags = 1 << ebc_pkg::RingFlagSkip;
    packet.action = "skip";
    skips_sent[d]++;
    deliver(d, packet);
  endfunction

  // Send a decided unit on the ring, or to the output at the tail
  local function void deliver(int unsigned d, ebc_ref_ring_packet packet);
    ebc_pkg::beam_cfg_t cfg;
    int unsigned flow;
    cfg = beam_at(packet.beam, packet.timestamp);
    flow = packet.beam * 4 + packet.stream;
    if (claimed_unit(packet.timestamp)) return;
    if (member(d, cfg) && cfg.role == ebc_pkg::RoleTail) begin
      if (lossy[flow].exists(packet.timestamp)) tail_lossy[flow].push_back(packet);
      else if (beam_held[flow] && packet.timestamp >= claim_to)
        beam_waiting[flow].push_back(tail_packet(packet, cfg));
      else beam_out[flow].push_back(tail_packet(packet, cfg));
      return;
    end
    packet.seal();
    flits_sent[d] += packet.flits.size();
    sent[d][flow].push_back(packet);
  endfunction

  // Beam packet of a finished unit
  local function ebc_ref_packet tail_packet(ebc_ref_ring_packet unit, ebc_pkg::beam_cfg_t cfg);
    ebc_ref_packet packet;
    packet = new();
    packet.kind = int'(ebc_pkg::PktBeam);
    packet.fmt = cfg.out_fmt == ebc_pkg::FmtC4 ? 1 : 0;
    packet.stream = unit.stream;
    packet.beam = unit.beam;
    packet.log2n = unit.log2n;
    packet.timestamp = unit.timestamp;
    packet.epoch = unit.beam_epoch;
    packet.stream_epoch = unit.stream_epoch;
    packet.node = node;
    packet.chunk = unit.chunk;
    packet.flags = unit.flags;
    packet.contributors = unit.contributors;
    packet.frames = 0;

    // Send a skip unit as its header alone
    if (unit.kind == 1) packet.payload_beats = 0;
    else packet.payload_beats = packet.fmt == 1 ? ebc_pkg::AntennaBeatsC4 : ebc_pkg::AntennaBeatsC8;
    packet.beats.push_back(packet.encode_header());
    for (int b = 0; b < packet.payload_beats; b++) begin
      bit [511:0] beat;
      beat = '0;
      if (packet.fmt == 1) begin
        for (int i = 0; i < 64; i++) beat[8*i+:8] = requantize(unit, 64 * b + i, 4);
      end else begin
        for (int i = 0; i < 32; i++) beat[16*i+:16] = requantize(unit, 32 * b + i, 8);
      end
      packet.beats.push_back(beat);
    end
    packet.parts = unit.parts;
    return packet;
  endfunction

  local function bit [15:0] requantize(ebc_ref_ring_packet unit, int unsigned c, int unsigned width);
    longint q_re, q_im;
    bit hit;
    int unsigned shift;
    shift = width == 8 ? ebc_pkg::BeamOutShift8 : ebc_pkg::BeamOutShift4;
    q_re = ebc_ref_ring_math::sat(ebc_ref_ring_math::rnd(unit.re[c], shift), width, hit);
    q_im = ebc_ref_ring_math::sat(ebc_ref_ring_math::rnd(unit.im[c], shift), width, hit);
    if (width == 8) return {q_im[7:0], q_re[7:0]};
    return {8'h0, q_im[3:0], q_re[3:0]};
  endfunction

  // Beam packet of a finished unit whose staging rows were lost. The lost rows
  // are sent as zeros and the packetizer sets the RAM error flag.
  function ebc_ref_packet tail_with_lost_rows(ebc_ref_ring_packet unit, bit [31:0] rows);
    ebc_ref_ring_packet hit;
    hit = unit.copy();
    for (int r = 0; r < ebc_pkg::ChunkRows; r++) begin
      if (!rows[r]) continue;
      for (int i = 0; i < ebc_pkg::BeamLanes; i++) begin
        hit.re[14*r+i] = 0;
        hit.im[14*r+i] = 0;
      end
    end
    if (rows != 0) hit.flags |= 1 << ebc_pkg::RingFlagRamError;
    return tail_packet(hit, beam_at(unit.beam, unit.timestamp));
  endfunction

  function bit claimed_unit(longint unsigned t);
    return t >= claim_from && t < claim_to;
  endfunction

  // Hand a held flow's tail predictions to the scoreboard
  function void release_beam(int unsigned flow);
    beam_held[flow] = 1'b0;
    while (beam_waiting[flow].size() > 0) beam_out[flow].push_back(beam_waiting[flow].pop_front());
  endfunction

  // Add this node's contribution to a claimed unit, without counting it
  function bit claim_add(ebc_ref_ring_packet packet);
    ebc_ref_packet chunk;
    longint unsigned saved_blanks[4];
    longint unsigned saved_sats[4];
    chunk = local_chunk(packet.stream, packet.timestamp);
    if (chunk == null) return 1'b0;
    saved_blanks = blanks;
    saved_sats = beam_sats;
    add_local(packet, chunk, beam_at(packet.beam, packet.timestamp));
    blanks = saved_blanks;
    beam_sats = saved_sats;
    packet.contributors++;
    packet.parts.push_back(part(packet));
    return 1'b1;
  endfunction

  // Start a claimed unit here, a skip packet or a generated one
  function ebc_ref_ring_packet claim_start(int unsigned beam, int unsigned stream,
                                           longint unsigned t, int unsigned kind);
    ebc_ref_ring_packet packet;
    packet = unit_header(beam, stream, t, kind);
    packet.action = "claimed";
    if (kind == 1) packet.flags = 1 << ebc_pkg::RingFlagSkip;
    else if (!claim_add(packet)) packet.flags = 1 << ebc_pkg::RingFlagBlank;
    return packet;
  endfunction

  function ebc_ref_packet claim_tail(ebc_ref_ring_packet unit);
    return tail_packet(unit, beam_at(unit.beam, unit.timestamp));
  endfunction

  // Relock: the time base is unlocked until lock() gives the new count.
  // Deadlines kept from the old time base no longer apply.
  function void relock();
    locked = 1'b0;
    for (int d = 0; d < 2; d++)
      for (int f = 0; f < ebc_pkg::NumFlows; f++) by_deadline[d][f].delete();
  endfunction

  // Decide every unit whose time has come at time-base count now
  function void advance(longint unsigned now);
    if (!locked || in_reset) return;
    for (int d = 0; d < 2; d++) begin
      for (int unsigned flow = 0; flow < ebc_pkg::NumFlows; flow++) begin
        int unsigned beam;
        int unsigned stream;
        beam = flow / 4;
        stream = flow % 4;
        if (stream >= num_streams) continue;
        forever begin
          longint unsigned t;
          ebc_pkg::beam_cfg_t cfg;
          t = next[d][flow];
          cfg = beam_at(beam, t);
          if (!member(d, cfg)) begin
            if (now < ready(t)) break;
          end else if (cfg.role == ebc_pkg::RoleHead) begin
            if (now < ready(t) + cfg.launch_delay) break;
            generate_unit(d, beam, stream, t, "launch");
          end else begin
            if (now < ready(t) + cfg.deadline) break;
            generate_unit(d, beam, stream, t, "deadline");
            by_deadline[d][flow][t] = 1'b1;
          end
          next[d][flow] = t + 512;
        end
      end
    end
  endfunction

  local function void count_drop(int unsigned d, ebc_pkg::ring_drop_e cause, longint unsigned p);
    drops[d][cause]++;
    if (p >= claim_to) drops_after_claims++;
  endfunction

  // Take a packet that arrived travelling in direction d at time-base count now
  function void receive(int unsigned d, ebc_ref_ring_packet packet, bit crc_good,
                        longint unsigned now, bit arrived_unlocked = 1'b0);
    ebc_pkg::beam_cfg_t cfg;
    ebc_ref_stream_setting setting;
    ebc_ref_ring_packet out;
    ebc_ref_packet chunk;
    int unsigned flow;
    longint unsigned p;
    longint unsigned n;
    bit first;
    bit at_lock;

    // A node in reset drops what arrives and counts nothing
    if (in_reset) return;

    // Take the lock state of the arrival, which the receive queue keeps with
    // the packet, so a packet that arrived unlocked stays unlocked after a lock
    at_lock = locked && !arrived_unlocked;
    if (at_lock) advance(now);
    if (!crc_good) begin
      count_drop(d, ebc_pkg::DropCrc, packet.timestamp);
      return;
    end
    if (packet.hops >= hop_limit) begin
      count_drop(d, ebc_pkg::DropHops, packet.timestamp);
      return;
    end

    // A kind, beam or stream outside the build, or a timestamp off the unit grid
    if (packet.kind > 1 || packet.beam >= ebc_pkg::NumBeams || packet.stream >= num_streams ||
        packet.timestamp % 512 != 0) begin
      count_drop(d, ebc_pkg::DropMismatch, packet.timestamp);
      return;
    end
    p = packet.timestamp;
    flow = packet.beam * 4 + packet.stream;

    // A packet that arrives the build's limit after its unit was ready is
    // late, whatever the settings of its unit
    if (at_lock && now >= ready(p) + ebc_ref_delay_limit(max_log2n)) begin
      count_drop(d, ebc_pkg::DropLate, packet.timestamp);
      return;
    end
    cfg = beam_at(packet.beam, p);

    // Forward the packets of a beam this node is not in
    if (cfg.role == ebc_pkg::RoleOff) begin
      out = packet.copy();
      out.hops++;
      out.source_node = node;
      out.action = "forward, off";
      deliver(d, out);
      return;
    end
    if (!(cfg.role inside {ebc_pkg::RoleMiddle, ebc_pkg::RoleTail}) || int'(cfg.dir) != d) begin
      count_drop(d, ebc_pkg::DropMismatch, packet.timestamp);
      return;
    end

    // No unit is ready while the time base is unlocked
    if (!at_lock) begin
      count_drop(d, ebc_pkg::DropEarly, packet.timestamp);
      return;
    end
    // A packet at its deadline is late. A unit that the model generated by a
    // deadline after the arrival count means the packet was handed over too late.
    if (p < next[d][flow]) begin
      if (by_deadline[d][flow].exists(p) && ready(p) + cfg.deadline > now)
        fail($sformatf("flow %0d unit %0d arrived at %0d, before the deadline by which the model generated it",
                       flow, p, now));
      count_drop(d, ebc_pkg::DropLate, packet.timestamp);
      return;
    end
    if (next[d][flow] >= 512 && by_deadline[d][flow].exists(next[d][flow] - 512) &&
        ready(next[d][flow] - 512) + beam_at(packet.beam, next[d][flow] - 512).deadline > now)
      fail($sformatf("flow %0d unit %0d arrived at %0d, before the deadline by which the model generated unit %0d",
                     flow, p, now, next[d][flow] - 512));
    if (now < ready(p)) begin
      count_drop(d, ebc_pkg::DropEarly, packet.timestamp);
      return;
    end
    setting = stream_at(packet.stream, p);
    n = longint'(1) << setting.log2n;
    if (packet.beam_epoch != cfg.epoch || packet.stream_epoch != setting.epoch ||
        packet.log2n != setting.log2n || packet.chunk != (n >= 512 ? int'((p % n) / 512) : 0)) begin
      count_drop(d, ebc_pkg::DropMismatch, packet.timestamp);
      return;
    end

    if (p == next[d][flow] && ready(p) + cfg.deadline - now < deadline_slack)
      deadline_slack = ready(p) + cfg.deadline - now;

    // Cover units lost upstream, the first from local data and the rest as skips
    first = 1'b1;
    for (longint unsigned u = next[d][flow]; u < p; u += 512) begin
      if (!member(d, beam_at(packet.beam, u))) continue;
      if (first) generate_unit(d, packet.beam, packet.stream, u, "catch-up");
      else skip_unit(d, packet.beam, packet.stream, u);
      first = 1'b0;
    end
    next[d][flow] = p + 512;

    out = packet.copy();
    out.hops++;
    out.source_node = node;
    if (packet.kind == 1) begin
      out.action = "forward, skip";
      deliver(d, out);
      return;
    end
    chunk = local_chunk(packet.stream, p);
    if (chunk == null) begin
      out.flags |= 1 << ebc_pkg::RingFlagBlank;
      out.action = "forward, local missing";
      missing_units[packet.stream]++;
    end else begin
      add_local(out, chunk, cfg);
      out.contributors++;
      out.parts.push_back(part(out));
      out.action = "combine";
      data_units++;
      if (!combined_log2n[flow].exists(out.log2n)) combined_log2n[flow][out.log2n] = 0;
      combined_log2n[flow][out.log2n]++;
    end
    deliver(d, out);
  endfunction
endclass

// The four nodes and their links
class ebc_ref_ring;
  int unsigned num_nodes;
  ebc_ref_ring_node nodes[$];
  int unsigned errors = 0;

  function new(int unsigned num_nodes, int unsigned num_streams, int unsigned max_log2n);
    this.num_nodes = num_nodes;
    for (int n = 0; n < num_nodes; n++) begin
      ebc_ref_ring_node ring_node;
      ring_node = new(n, num_streams, max_log2n);
      nodes.push_back(ring_node);
    end
    if (!ebc_ref_ring_math::crc_self_test()) begin
      errors++;
      $display("ERROR ebc_ref ring: the CRC bit loop misses the check value of CRC-32");
    end
  endfunction

  // Node reached by the output of node n travelling in direction d
  function int unsigned downstream(int unsigned n, int unsigned d);
    return d == 0 ? (n + 1) % num_nodes : (n + num_nodes - 1) % num_nodes;
  endfunction

  function int unsigned upstream(int unsigned n, int unsigned d);
    return downstream(n, 1 - d);
  endfunction

  // Unit that a sender passes on when it started the given hops upstream: the
  // first node generated it, or made it a skip, and every member after it
  // combined it, or forwarded it without local data. Null when the first node
  // is not a member.
  function ebc_ref_ring_packet claimed(int unsigned beam, int unsigned stream, longint unsigned t,
                                       int unsigned sender, int unsigned d, int unsigned kind,
                                       int unsigned hops);
    int unsigned chain[$];
    int unsigned node;
    ebc_ref_ring_packet packet;

    // Walk upstream from the sender to the first node
    if (hops >= num_nodes) return null;
    node = sender;
    chain.push_front(node);
    while (chain.size() <= hops) begin
      node = upstream(node, d);
      chain.push_front(node);
    end
    if (!nodes[chain[0]].member(d, nodes[chain[0]].beam_at(beam, t))) return null;

    // Generate at the first node and combine or forward at every node after it
    packet = nodes[chain[0]].claim_start(beam, stream, t, kind);
    for (int i = 1; i < chain.size(); i++) begin
      packet.hops++;
      if (kind == 1 || !nodes[chain[i]].member(d, nodes[chain[i]].beam_at(beam, t))) continue;
      if (!nodes[chain[i]].claim_add(packet)) packet.flags |= 1 << ebc_pkg::RingFlagBlank;
    end
    packet.source_node = sender;
    return packet;
  endfunction

  function int unsigned error_count();
    int unsigned total;
    total = errors;
    foreach (nodes[n]) total += nodes[n].errors;
    return total;
  endfunction
endclass
