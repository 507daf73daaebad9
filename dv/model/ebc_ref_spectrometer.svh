// Spectrometer model

class ebc_ref_spectrometer;
  int unsigned stream;
  int unsigned node_id;
  int unsigned errors;

  // Accumulator words, one per kept channel of the largest length
  bit [31:0] power[];
  bit [15:0] saturations[];
  bit incomplete[];

  // Integration in progress
  bit active;
  longint unsigned first_count;
  int unsigned log2n;
  int unsigned epoch;
  int unsigned length;
  int unsigned frames_seen;
  int unsigned accumulated;
  int unsigned left_out;
  bit [4:0] left_flags;

  // Frames of every integration are kept when keep_frames is set. The dumps are predicted long
  // before the accumulators see their frames, so the window is applied when a dump is compared
  bit keep_frames = 1'b0;
  longint unsigned damage_from = '1;
  longint unsigned damage_to = 0;
  bit [31:0] frame_power[$][];
  bit frame_saturated[$][];

  // Predicted dump packets and totals since construction
  ebc_ref_packet dumps[$];
  longint unsigned dump_count;
  longint unsigned short_count;
  longint unsigned packet_count;
  longint unsigned saturated_channels;

  function new(int unsigned stream, int unsigned max_log2n, int unsigned node_id);
    int unsigned words;
    this.stream = stream;
    this.node_id = node_id;
    words = (1 << max_log2n) * 7 / 8;
    power = new[words];
    saturations = new[words];
    incomplete = new[words];
    foreach (power[c]) begin
      power[c] = '0;
      saturations[c] = '0;
      incomplete[c] = 1'b0;
    end
    active = 1'b0;
    errors = 0;
    dump_count = 0;
    short_count = 0;
    packet_count = 0;
    saturated_channels = 0;
  endfunction

  local function void fail(string message);
    errors++;
    $error("ebc_ref spectrometer %0d: %s", stream, message);
  endfunction

  // Length in force, raised so that an integration spans 8,192 samples
  static function int unsigned length_in_force(ebc_pkg::stream_cfg_t cfg);
    int unsigned minimum;
    minimum = ebc_pkg::SpecMinSamples >> cfg.log2n;
    return int'(cfg.spec_frames) > minimum ? int'(cfg.spec_frames) : minimum;
  endfunction

  // A landing that changes the length or a spectrometer field ends the integration before it
  static function bit ends_integration(ebc_pkg::stream_cfg_t now, bit stop,
                                       ebc_pkg::stream_cfg_t next);
    if (stop) return 1'b1;
    return next.enable != now.enable || next.log2n != now.log2n ||
        next.spec_enable != now.spec_enable || next.spec_frames != now.spec_frames;
  endfunction

  // Take the 8+8 channels of one frame; cut says that the next frame ends the integration
  function void take_frame(longint unsigned start, ebc_pkg::stream_cfg_t cfg, bit [4:0] flags,
                           bit [15:0] c8[], bit saturated[], bit cut);
    int unsigned kept;
    if (!cfg.spec_enable) return;
    kept = (1 << cfg.log2n) * 7 / 8;

    // Open an integration on its first frame
    if (!active) begin
      active = 1'b1;
      first_count = start;
      log2n = cfg.log2n;
      epoch = cfg.epoch;
      length = length_in_force(cfg);
      frames_seen = 0;
      accumulated = 0;
      left_out = 0;
      left_flags = '0;
      frame_power.delete();
      frame_saturated.delete();
    end else if (cfg.log2n != log2n || length_in_force(cfg) != length) begin
      fail($sformatf("frame %0d changes the integration of frame %0d", start, first_count));
    end
    frames_seen++;

    // Add the frame, or leave it out by the flags of its first channel
    if (flags != '0) begin
      left_out++;
      left_flags |= flags;
    end else begin
      accumulated++;
      for (int unsigned c = 0; c < kept; c++) begin
        int re;
        int im;
        re = int'($signed(c8[c][7:0]));
        im = int'($signed(c8[c][15:8]));
        power[c] += 32'(re * re + im * im);
        if (saturated[c]) begin
          saturations[c] += 16'd1;
          saturated_channels++;
        end
      end
      keep_frame(kept, c8, saturated);
    end

    if (frames_seen == length || cut) dump(frames_seen < length);
  endfunction

  // Keep the contribution of an accumulated frame while damage is allowed
  local function void keep_frame(int unsigned kept, bit [15:0] c8[], bit saturated[]);
    bit [31:0] power_row[];
    bit saturated_row[];
    if (!keep_frames) return;
    power_row = new[kept];
    saturated_row = new[kept];
    for (int unsigned c = 0; c < kept; c++) begin
      int re;
      int im;
      re = int'($signed(c8[c][7:0]));
      im = int'($signed(c8[c][15:8]));
      power_row[c] = 32'(re * re + im * im);
      saturated_row[c] = saturated[c];
    end
    frame_power.push_back(power_row);
    frame_saturated.push_back(saturated_row);
  endfunction

  // A word whose read in frame f fails restarts there, so it holds the sum of frames f to the end
  local function void add_damage(ebc_ref_packet packet, int unsigned first_word,
                                 int unsigned words);
    bit [31:0] power_sum[];
    bit [15:0] saturation_sum[];
    int unsigned frames;
    frames = frame_power.size();
    if (!keep_frames || frames != accumulated) return;
    power_sum = new[words];
    saturation_sum = new[words];
    foreach (power_sum[i]) begin
      power_sum[i] = '0;
      saturation_sum[i] = '0;
    end
    packet.frames_kept = frames;
    for (int unsigned k = 0; k < frames * words; k++) packet.damaged_words.push_back('0);
    for (int f = int'(frames) - 1; f >= 0; f--) begin
      for (int unsigned i = 0; i < words; i++) begin
        power_sum[i] += frame_power[f][first_word+i];
        if (frame_saturated[f][first_word+i]) saturation_sum[i] += 16'd1;
        packet.damaged_words[f*words+i] = {15'h0, 1'b1, saturation_sum[i], power_sum[i]};
      end
    end
  endfunction

  // Dumps of integrations that overlap damage_from to damage_to may carry restarted words
  function bit may_be_damaged(ebc_ref_packet packet);
    longint unsigned span;
    span = longint'(packet.frames + packet.left_out) << packet.log2n;
    return damage_from != '1 && packet.timestamp + span >= damage_from &&
        packet.timestamp <= damage_to;
  endfunction

  // Send every word of the integration's length and clear it
  local function void dump(bit cut_short);
    int unsigned kept;
    int unsigned per_packet;
    int unsigned packets;
    kept = (1 << log2n) * 7 / 8;
    per_packet = kept < ebc_pkg::ChunkChannels ? kept : ebc_pkg::ChunkChannels;
    packets = kept / per_packet;
    for (int unsigned j = 0; j < packets; j++) begin
      ebc_ref_packet packet;
      bit word_incomplete;
      packet = new();
      packet.kind = ebc_pkg::PktSpectrum;
      packet.fmt = 0;
      packet.stream = stream;
      packet.beam = 0;
      packet.log2n = log2n;
      packet.timestamp = first_count;
      packet.epoch = epoch;
      packet.node = node_id;
      packet.chunk = j;
      packet.contributors = 0;
      packet.payload_beats = per_packet / ebc_pkg::SpecWordsPerBeat;
      packet.frames = accumulated;
      packet.left_out = left_out;
      packet.stream_epoch = 0;
      word_incomplete = 1'b0;
      for (int unsigned c = j * per_packet; c < (j + 1) * per_packet; c++)
      word_incomplete |= incomplete[c];
      packet.flags = {2'b00, cut_short, left_flags[4] | word_incomplete, left_flags[3:0]};
      packet.beats.push_back(packet.encode_header());
      for (int unsigned b = 0; b < packet.payload_beats; b++) begin
        bit [511:0] beat;
        beat = '0;
        for (int unsigned i = 0; i < ebc_pkg::SpecWordsPerBeat; i++) begin
          int unsigned c;
          c = j * per_packet + b * ebc_pkg::SpecWordsPerBeat + i;
          beat[64*i+:64] = {15'h0, incomplete[c], saturations[c], power[c]};
        end
        packet.beats.push_back(beat);
      end
      add_damage(packet, j * per_packet, per_packet);
      dumps.push_back(packet);
      packet_count++;
    end

    // Clear the words in the same pass
    for (int unsigned c = 0; c < kept; c++) begin
      power[c] = '0;
      saturations[c] = '0;
      incomplete[c] = 1'b0;
    end
    dump_count++;
    if (cut_short) short_count++;
    active = 1'b0;
  endfunction
endclass
