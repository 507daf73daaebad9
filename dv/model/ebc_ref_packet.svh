// Output packet

// One node's contribution to a beam partial sum
typedef struct {
  int unsigned node;
  longint unsigned timestamp;
  int unsigned beam_epoch;
  int unsigned stream_epoch;
} ebc_ref_part_t;

class ebc_ref_packet;
  bit [511:0] beats[$];
  int unsigned
      kind,
      fmt,
      stream,
      beam,
      log2n,
      epoch,
      node,
      chunk,
      flags,
      contributors,
      payload_beats,
      frames,
      stream_epoch,
      left_out;
  longint unsigned timestamp;

  // Words that a double-bit error may leave in a dump packet, frames_kept sets of payload words
  int unsigned frames_kept = 0;
  bit [63:0] damaged_words[$];

  // The 8+8 channels of an antenna chunk, and the contributions to a beam chunk
  bit [15:0] local_c8[];
  ebc_ref_part_t parts[$];

  function void keep_local(bit [15:0] c8[], int unsigned first);
    local_c8 = new[ebc_pkg::ChunkChannels];
    foreach (local_c8[c]) local_c8[c] = c8[first+c];
  endfunction

  // Fill the fields from the header beat
  function void decode();
    ebc_pkg::out_hdr_t header;
    if (beats.size() == 0) return;
    header = beats[0];
    kind = int'(header.kind);
    fmt = int'(header.format);
    stream = int'(header.stream);
    beam = int'(header.beam);
    log2n = int'(header.log2n);
    timestamp = longint'(header.timestamp);
    epoch = int'(header.epoch);
    node = int'(header.node);
    chunk = int'(header.chunk);
    flags = int'(header.flags);
    contributors = int'(header.contributors);
    payload_beats = int'(header.payload_beats);
    frames = int'(header.frames);
    stream_epoch = kind == int'(ebc_pkg::PktBeam) ? int'(header.reserved[15:0]) : 0;
    left_out = kind == int'(ebc_pkg::PktSpectrum) ? int'(header.reserved[31:16]) : 0;
  endfunction

  // Build the header beat from the fields
  function bit [511:0] encode_header();
    ebc_pkg::out_hdr_t header;
    header = '0;
    header.kind = ebc_pkg::pkt_kind_e'(kind[3:0]);
    header.format = fmt[3:0];
    header.stream = stream[7:0];
    header.beam = beam[7:0];
    header.log2n = log2n[7:0];
    header.timestamp = timestamp;
    header.epoch = epoch[15:0];
    header.node = node[15:0];
    header.chunk = chunk[7:0];
    header.flags = flags[7:0];
    header.contributors = contributors[7:0];
    header.payload_beats = payload_beats[7:0];
    header.frames = frames;
    if (kind == int'(ebc_pkg::PktBeam)) header.reserved[15:0] = stream_epoch[15:0];
    if (kind == int'(ebc_pkg::PktSpectrum)) header.reserved[31:16] = left_out[15:0];
    return header;
  endfunction

  function string sprint();
    return {
      $sformatf(
          "kind %0d stream %0d beam %0d ts %0d log2n %0d chunk %0d fmt %0d epoch 0x%04h node %0d flags 0x%02h contrib %0d beats %0d/%0d frames %0d",
          kind,
          stream,
          beam,
          timestamp,
          log2n,
          chunk,
          fmt,
          epoch,
          node,
          flags,
          contributors,
          payload_beats,
          beats.size() - 1,
          frames
      ),
      kind == int'(ebc_pkg::PktSpectrum) ? $sformatf(" left out %0d", left_out) : ""
    };
  endfunction

  // Name the first header field that differs
  local function string header_difference(bit [511:0] expected, bit [511:0] seen);
    ebc_pkg::out_hdr_t e;
    ebc_pkg::out_hdr_t s;
    e = expected;
    s = seen;
    if (e.kind != s.kind) return $sformatf("kind %0d, seen %0d", e.kind, s.kind);
    if (e.format != s.format) return $sformatf("format %0d, seen %0d", e.format, s.format);
    if (e.stream != s.stream) return $sformatf("stream %0d, seen %0d", e.stream, s.stream);
    if (e.beam != s.beam) return $sformatf("beam %0d, seen %0d", e.beam, s.beam);
    if (e.log2n != s.log2n) return $sformatf("log2n %0d, seen %0d", e.log2n, s.log2n);
    if (e.timestamp != s.timestamp)
      return $sformatf("timestamp %0d, seen %0d", e.timestamp, s.timestamp);
    if (e.epoch != s.epoch) return $sformatf("epoch 0x%04h, seen 0x%04h", e.epoch, s.epoch);
    if (e.node != s.node) return $sformatf("node %0d, seen %0d", e.node, s.node);
    if (e.chunk != s.chunk) return $sformatf("chunk %0d, seen %0d", e.chunk, s.chunk);
    if (e.flags != s.flags) return $sformatf("flags 0x%02h, seen 0x%02h", e.flags, s.flags);
    if (e.contributors != s.contributors)
      return $sformatf("contributors %0d, seen %0d", e.contributors, s.contributors);
    if (e.payload_beats != s.payload_beats)
      return $sformatf("payload beats %0d, seen %0d", e.payload_beats, s.payload_beats);
    if (e.frames != s.frames) return $sformatf("frames %0d, seen %0d", e.frames, s.frames);
    if (e.reserved[31:16] != s.reserved[31:16])
      return $sformatf("left out %0d, seen %0d", e.reserved[31:16], s.reserved[31:16]);
    if (e.reserved[15:0] != s.reserved[15:0])
      return $sformatf("bits 207:192 0x%04h, seen 0x%04h", e.reserved[15:0], s.reserved[15:0]);
    return $sformatf("reserved bits 0x%0h, seen 0x%0h", e.reserved, s.reserved);
  endfunction

  // Locate the first payload channel that differs
  local function string payload_difference(int beat, bit [511:0] expected, bit [511:0] seen);
    int width;
    int per_beat;
    if (kind == int'(ebc_pkg::PktSpectrum)) return word_difference(beat, expected, seen);
    width = (fmt == 1) ? 8 : 16;
    per_beat = 512 / width;
    for (int i = 0; i < per_beat; i++) begin
      bit [15:0] e;
      bit [15:0] s;
      e = 16'((expected >> (i * width)) & ((512'd1 << width) - 1));
      s = 16'((seen >> (i * width)) & ((512'd1 << width) - 1));
      if (e != s) begin
        return $sformatf(
            "payload beat %0d channel %0d (kept channel %0d): expected 0x%0h, seen 0x%0h",
            beat,
            i,
            (beat - 1) * per_beat + i,
            e,
            s
        );
      end
    end
    return $sformatf("payload beat %0d differs", beat);
  endfunction

  // Locate the first spectrometer word that differs
  local function string word_difference(int beat, bit [511:0] expected, bit [511:0] seen);
    for (int i = 0; i < ebc_pkg::SpecWordsPerBeat; i++) begin
      bit [63:0] e;
      bit [63:0] s;
      e = expected[64*i+:64];
      s = seen[64*i+:64];
      if (e != s)
        return $sformatf(
            "payload beat %0d word %0d (channel %0d of the dump): expected power %0d saturations %0d incomplete %0d, seen 0x%016h",
            beat,
            i,
            chunk * ebc_pkg::ChunkChannels + (beat - 1) * ebc_pkg::SpecWordsPerBeat + i,
            e[31:0],
            e[47:32],
            e[48],
            s
        );
    end
    return $sformatf("payload beat %0d differs", beat);
  endfunction

  // Dump comparison where each word is exact, or marked incomplete with the sum from a later frame
  function bit compare_damaged(ebc_ref_packet seen, output string why, output int unsigned damaged);
    bit [511:0] header;
    bit any_incomplete;
    int unsigned words;
    damaged = 0;
    why = "";
    if (seen == null || seen.beats.size() != beats.size() || frames_kept == 0) begin
      why = "no damage allowed for this packet";
      return 1'b0;
    end
    words = (beats.size() - 1) * ebc_pkg::SpecWordsPerBeat;
    any_incomplete = 1'b0;
    for (int unsigned w = 0; w < words; w++) begin
      bit [63:0] want;
      bit [63:0] got;
      bit found;
      want = beats[1+w/ebc_pkg::SpecWordsPerBeat][64*(w%ebc_pkg::SpecWordsPerBeat)+:64];
      got  = seen.beats[1+w/ebc_pkg::SpecWordsPerBeat][64*(w%ebc_pkg::SpecWordsPerBeat)+:64];
      if (got == want) continue;
      found = 1'b0;
      for (int unsigned f = 0; f < frames_kept; f++)
        if (got == damaged_words[f*words+w]) found = 1'b1;
      if (!found) begin
        why = $sformatf("word %0d is 0x%016h, expected 0x%016h or a later partial sum", w, got,
                        want);
        return 1'b0;
      end
      damaged++;
      any_incomplete = 1'b1;
    end

    // The header differs at most in flag bit 4, which an incomplete word sets
    header = seen.beats[0];
    if (any_incomplete) begin
      ebc_pkg::out_hdr_t fields;
      fields = header;
      if (fields.flags[4] != 1'b1) begin
        why = "incomplete words without flag bit 4";
        return 1'b0;
      end
      fields.flags[4] = flags[4];
      header = fields;
    end
    if (header != beats[0]) begin
      why = {"header ", header_difference(beats[0], seen.beats[0])};
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Bit-exact comparison, why names the first difference
  function bit compare(ebc_ref_packet seen, output string why);
    why = "";
    if (seen == null) begin
      why = "no packet seen";
      return 1'b0;
    end
    if (seen.beats.size() == 0 || beats.size() == 0) begin
      why = $sformatf("beats %0d, seen %0d", beats.size(), seen.beats.size());
      return 1'b0;
    end
    if (beats[0] != seen.beats[0]) begin
      why = {"header ", header_difference(beats[0], seen.beats[0])};
      return 1'b0;
    end
    if (beats.size() != seen.beats.size()) begin
      why = $sformatf("beats %0d, seen %0d", beats.size(), seen.beats.size());
      return 1'b0;
    end
    for (int b = 1; b < beats.size(); b++) begin
      if (beats[b] != seen.beats[b]) begin
        why = payload_difference(b, beats[b], seen.beats[b]);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction
endclass
