// Scoreboard

class ebc_tb_scoreboard;
  string name;
  int unsigned num_streams;
  ebc_ref_node model;
  ebc_tb_sink sink;
  ebc_tb_gateway gateway;
  ebc_tb_cp cp;
  int unsigned playout_guard = 8;
  longint unsigned core_period = 16;

  // Drops are allowed under backpressure, and then counted. A test can allow
  // dump drops alone.
  bit allow_drops = 1'b0;
  bit allow_spec_drops = 1'b0;

  // A stream whose stop was refused keeps running, and its unsent predictions are dropped
  bit still_running[4];

  // Settings events of the model by stream, in count order, kept after they land
  ebc_ref_event_t landings[4][$];
  int unsigned settings_errors = 0;

  ebc_ref_packet expected[4][$];
  ebc_tb_seen seen[4][$];
  int unsigned matched[4];
  int unsigned missing[4];
  int unsigned mismatches = 0;
  int unsigned discarded = 0;

  // Beam packets from the tail, matched by beam, stream and timestamp
  ebc_tb_seen beam_seen[ebc_pkg::NumFlows][$];
  int unsigned beam_matched = 0;
  int unsigned beam_mismatches = 0;
  longint unsigned beam_stop_before = '1;
  longint unsigned beam_last[ebc_pkg::NumFlows];
  bit beam_any[ebc_pkg::NumFlows];
  bit beam_matched_units[ebc_pkg::NumFlows][longint unsigned];
  int unsigned beam_headers_matched = 0;

  // Beam packets may be dropped under backpressure, and the units dropped are kept per flow
  bit allow_beam_drops = 1'b0;
  longint unsigned beam_dropped[ebc_pkg::NumFlows][$];

  // Packets between two counts that carry flags, antenna chunks counted, fewest contributors
  longint unsigned quality_from = '1;
  longint unsigned quality_to = '1;
  int unsigned beam_flagged = 0;
  int unsigned beam_fewest[ebc_pkg::NumFlows];
  int unsigned antenna_flagged = 0;
  int unsigned quality_chunks[4];

  // Spectrometer dumps, matched per stream by timestamp and packet number
  ebc_ref_packet spec_expected[4][$];
  ebc_tb_seen spec_seen[4][$];
  int unsigned spec_matched[4];
  int unsigned spec_missing[4];

  // Dump packets that matched with words a double-bit error restarted, and those words
  int unsigned spec_damaged[4];
  int unsigned damaged_words = 0;
  int unsigned spec_mismatches = 0;

  // Latency in core cycles from the ingest beat to the output header
  longint unsigned latency_min[4];
  longint unsigned latency_max[4];
  int unsigned latency_samples[4];

  function new(string name, int unsigned num_streams, ebc_tb_sink sink, ebc_tb_gateway gateway,
               ebc_tb_cp cp);
    this.name = name;
    this.num_streams = num_streams;
    this.sink = sink;
    this.gateway = gateway;
    this.cp = cp;
    for (int s = 0; s < 4; s++) begin
      matched[s] = 0;
      missing[s] = 0;
      latency_min[s] = '1;
      latency_max[s] = 0;
      latency_samples[s] = 0;
    end
    for (int f = 0; f < ebc_pkg::NumFlows; f++) begin
      beam_any[f] = 1'b0;
      beam_fewest[f] = '1;
    end
    for (int s = 0; s < 4; s++) quality_chunks[s] = 0;
    for (int s = 0; s < 4; s++) begin
      spec_matched[s] = 0;
      spec_missing[s] = 0;
      spec_damaged[s] = 0;
    end
  endfunction

  // Follow the model's settings events, keeping those that landed and dropping cancelled ones
  local function void track_landings();
    bit reached_any;
    longint unsigned reached;
    reached_any = model.pushed_any && model.last_count >= ebc_pkg::ResamplerLatency;
    reached = reached_any ? model.last_count - ebc_pkg::ResamplerLatency : 0;
    for (int s = 0; s < num_streams; s++) begin
      for (int i = landings[s].size() - 1; i >= 0; i--) begin
        bit queued;
        if (reached_any && landings[s][i].at <= reached) continue;
        queued = 1'b0;
        foreach (model.streams[s].events[j])
        if (model.streams[s].events[j].at == landings[s][i].at) queued = 1'b1;
        if (!queued) landings[s].delete(i);
      end
      foreach (model.streams[s].events[j]) begin
        ebc_ref_event_t entry;
        int position;
        bit known;
        entry = model.streams[s].events[j];
        known = 1'b0;
        foreach (landings[s][i]) if (landings[s][i].at == entry.at) known = 1'b1;
        if (known) continue;
        position = landings[s].size();
        while (position > 0 && landings[s][position-1].at > entry.at) position--;
        landings[s].insert(position, entry);
      end
    end
  endfunction

  // Landing in force at a count, or -1 before the first
  local function int in_force(int unsigned stream, longint unsigned count);
    in_force = -1;
    foreach (landings[stream][i]) if (landings[stream][i].at <= count) in_force = i;
  endfunction

  // Start of the refill, the latest start or length change at or before a landing
  local function longint unsigned refill_floor(int unsigned stream, int index);
    while (index > 0 && !landings[stream][index-1].stop &&
           landings[stream][index-1].cfg.log2n == landings[stream][index].cfg.log2n)
    index--;
    return landings[stream][index].at;
  endfunction

  local static function bit header_matches(ebc_ref_packet packet, ebc_pkg::stream_cfg_t cfg);
    return packet.log2n == int'(cfg.log2n) && packet.fmt == int'(cfg.out_fmt == ebc_pkg::FmtC4) &&
        packet.epoch == int'(cfg.epoch);
  endfunction

  // Compare the header with the model's settings in force at its timestamp
  local function void check_settings(ebc_tb_seen item);
    ebc_ref_packet packet;
    ebc_pkg::stream_cfg_t cfg;
    longint unsigned length;
    longint unsigned frame;
    longint unsigned floor;
    int unsigned chunk;
    int unsigned beats;
    bit refill;
    int index;
    string wrong;
    packet = item.packet;
    index  = in_force(packet.stream, packet.timestamp);
    if (index < 0 || landings[packet.stream][index].stop) begin
      settings_errors++;
      ebc_tb_log::error($sformatf(
                        "%s: stream %0d chunk %0d lies outside every run the model landed",
                        name,
                        packet.stream,
                        packet.timestamp
                        ));
      return;
    end
    cfg = landings[packet.stream][index].cfg;

    // Fields that follow from the bank and the landings
    length = 64'd1 << cfg.log2n;
    chunk = length >= ChunkSamples ? int'((packet.timestamp % length) / ChunkSamples) : 0;
    frame = packet.timestamp - chunk * ChunkSamples;
    floor = refill_floor(packet.stream, index);
    refill = frame - floor < 7 * length;
    beats = cfg.out_fmt == ebc_pkg::FmtC4 ? ebc_pkg::AntennaBeatsC4 : ebc_pkg::AntennaBeatsC8;

    wrong = "";
    if (packet.timestamp % ChunkSamples != 0) wrong = {wrong, " timestamp off the chunk grid"};
    if (packet.log2n != int'(cfg.log2n))
      wrong = {wrong, $sformatf(" log2n %0d/%0d", packet.log2n, cfg.log2n)};
    if (packet.fmt != int'(cfg.out_fmt == ebc_pkg::FmtC4))
      wrong = {wrong, $sformatf(" format %0d/%0d", packet.fmt, cfg.out_fmt == ebc_pkg::FmtC4)};
    if (packet.epoch != int'(cfg.epoch))
      wrong = {wrong, $sformatf(" epoch 0x%04h/0x%04h", packet.epoch, cfg.epoch)};
    if (packet.chunk != chunk) wrong = {wrong, $sformatf(" chunk %0d/%0d", packet.chunk, chunk)};
    if (packet.flags[0] != refill)
      wrong = {wrong, $sformatf(" refill %0d/%0d", packet.flags[0], refill)};
    if (packet.payload_beats != beats)
      wrong = {wrong, $sformatf(" payload beats %0d/%0d", packet.payload_beats, beats)};
    if (wrong == "") return;

    // Name the boundary that the packet crossed, if its fields belong to a neighbour
    settings_errors++;
    if (index + 1 < landings[packet.stream].size() && !landings[packet.stream][index+1].stop &&
        header_matches(
            packet, landings[packet.stream][index+1].cfg
        ))
      wrong = {
        wrong,
        $sformatf(
            ", which are the settings armed for %0d, before that count",
            landings[packet.stream][index+1].at
        )
      };
    else if (index > 0 && !landings[packet.stream][index-1].stop && header_matches(
            packet, landings[packet.stream][index-1].cfg
        ))
      wrong = {
        wrong,
        $sformatf(
            ", which are the settings replaced at %0d, after that count",
            landings[packet.stream][index].at
        )
      };
    ebc_tb_log::error($sformatf(
                      "%s: stream %0d chunk %0d under the landing at %0d differs (seen/expected):%s",
                      name,
                      packet.stream,
                      packet.timestamp,
                      landings[packet.stream][index].at,
                      wrong
                      ));
  endfunction

  // Landings near a chunk that change what only the payload shows
  local function string payload_landing(int unsigned stream, longint unsigned timestamp);
    foreach (landings[stream][i]) begin
      ebc_pkg::stream_cfg_t old_cfg;
      ebc_pkg::stream_cfg_t new_cfg;
      longint unsigned span;
      if (i == 0 || landings[stream][i].stop || landings[stream][i-1].stop) continue;
      old_cfg = landings[stream][i-1].cfg;
      new_cfg = landings[stream][i].cfg;
      span = 64'd8 << (old_cfg.log2n > new_cfg.log2n ? old_cfg.log2n : new_cfg.log2n);
      if (timestamp + span < landings[stream][i].at || timestamp >= landings[stream][i].at + span)
        continue;
      if (old_cfg.gain_bank == new_cfg.gain_bank && old_cfg.fft_scale == new_cfg.fft_scale &&
          old_cfg.dither == new_cfg.dither && !new_cfg.model_load)
        continue;
      return $sformatf(
          " (the landing at %0d changes gain bank %0d to %0d, scaling 0x%04h to 0x%04h, dither %0d to %0d, model load %0d)",
          landings[stream][i].at,
          old_cfg.gain_bank,
          new_cfg.gain_bank,
          old_cfg.fft_scale,
          new_cfg.fft_scale,
          old_cfg.dither,
          new_cfg.dither,
          new_cfg.model_load
      );
    end
    return "";
  endfunction

  local function void measure(ebc_tb_seen item);
    longint unsigned cycles;
    int unsigned s;
    s = item.packet.stream;
    if (!gateway.stamp_time.exists(item.packet.timestamp)) return;
    if (gateway.stamp_lateness[item.packet.timestamp] != 0) return;
    if (gateway.stamp_time[item.packet.timestamp] > item.header_time) return;
    cycles = (item.header_time - gateway.stamp_time[item.packet.timestamp]) / core_period;
    if (cycles < latency_min[s]) latency_min[s] = cycles;
    if (cycles > latency_max[s]) latency_max[s] = cycles;
    latency_samples[s]++;
  endfunction

  // Name the predicted chunk whose payload the packet carries, to tell labels from data
  local function string same_payload(ebc_ref_packet got, int unsigned stream);
    foreach (expected[stream][i]) begin
      ebc_ref_packet want;
      bit equal;
      want  = expected[stream][i];
      equal = want.beats.size() == got.beats.size();
      for (int b = 1; equal && b < got.beats.size(); b++) equal = want.beats[b] == got.beats[b];
      if (equal)
        return $sformatf(
            " (its payload is that of predicted chunk %0d, header %s)",
            want.timestamp,
            want.sprint()
        );
    end
    return "";
  endfunction

  // Take new packets from both sides and compare what pairs up
  function void step();
    if (model != null) track_landings();
    while (sink.packets.size() > 0) begin
      ebc_tb_seen item;
      item = sink.packets.pop_front();
      if (item.packet.kind == int'(ebc_pkg::PktBeam)) begin
        take_beam(item);
        continue;
      end
      if (item.packet.kind == int'(ebc_pkg::PktSpectrum) && item.packet.stream < num_streams) begin
        spec_seen[item.packet.stream].push_back(item);
        continue;
      end
      if (item.packet.kind != int'(ebc_pkg::PktAntenna) || item.packet.stream >= num_streams) begin
        ebc_tb_log::error($sformatf("%s: unexpected packet %s", name, item.packet.sprint()));
        continue;
      end
      check_settings(item);
      if (!sink.ever_stalled) measure(item);
      seen[item.packet.stream].push_back(item);
    end
    if (model == null) return;
    compare_beams();
    compare_dumps();
    for (int s = 0; s < num_streams; s++) begin
      while (model.num_ready(
          s
      ) > 0) begin
        ebc_ref_packet packet;
        packet = model.pop(s);
        packet.decode();
        expected[s].push_back(packet);
      end
      while (seen[s].size() > 0 && expected[s].size() > 0) begin
        ebc_ref_packet want;
        ebc_ref_packet got;
        string why;
        want = expected[s][0];
        got  = seen[s][0].packet;
        if (allow_drops && got.timestamp > want.timestamp) begin
          missing[s]++;
          void'(expected[s].pop_front());
          continue;
        end
        if (got.timestamp != want.timestamp) begin
          mismatches++;
          ebc_tb_log::error($sformatf(
                            "%s: stream %0d sent chunk %0d, the model expects chunk %0d%s",
                            name,
                            s,
                            got.timestamp,
                            want.timestamp,
                            same_payload(
                                got, s
                            )
                            ));
        end else if (!want.compare(got, why)) begin
          mismatches++;
          ebc_tb_log::error($sformatf(
                            "%s: stream %0d chunk %0d differs: %s%s",
                            name,
                            s,
                            got.timestamp,
                            why,
                            payload_landing(
                                s, got.timestamp
                            )
                            ));
          ebc_tb_log::info($sformatf("%s:   expected %s", name, want.sprint()));
          ebc_tb_log::info($sformatf("%s:   seen     %s", name, got.sprint()));
        end else begin
          matched[s]++;
        end
        if (got.timestamp >= quality_from && got.timestamp < quality_to) begin
          quality_chunks[s]++;
          if (got.flags != 0) antenna_flagged++;
        end
        void'(expected[s].pop_front());
        void'(seen[s].pop_front());
      end
    end
  endfunction

  // Every unit of a flow leaves the tail once and in order
  local function void take_beam(ebc_tb_seen item);
    ebc_ref_packet got;
    int unsigned   flow;
    got = item.packet;
    if (got.beam >= ebc_pkg::NumBeams || got.stream >= num_streams) begin
      ebc_tb_log::error($sformatf("%s: unexpected beam packet %s", name, got.sprint()));
      return;
    end
    flow = got.beam * 4 + got.stream;
    if (beam_any[flow] && got.timestamp != beam_last[flow] + ChunkSamples &&
        !(allow_beam_drops && got.timestamp > beam_last[flow]))
      ebc_tb_log::error($sformatf(
                        "%s: beam %0d stream %0d sent unit %0d after unit %0d",
                        name,
                        got.beam,
                        got.stream,
                        got.timestamp,
                        beam_last[flow]
                        ));
    beam_any[flow]  = 1'b1;
    beam_last[flow] = got.timestamp;
    if (got.timestamp >= beam_stop_before) return;
    beam_seen[flow].push_back(item);
  endfunction

  local function void compare_beams();
    if (model == null || model.ring == null) return;
    for (int f = 0; f < ebc_pkg::NumFlows; f++) begin
      while (beam_seen[f].size() > 0 && model.ring.beam_out[f].size() > 0) begin
        ebc_ref_packet want;
        ebc_ref_packet got;
        string why;
        want = model.ring.beam_out[f][0];
        got  = beam_seen[f][0].packet;
        if (want.timestamp < got.timestamp && allow_beam_drops) begin
          beam_dropped[f].push_back(want.timestamp);
          void'(model.ring.beam_out[f].pop_front());
          continue;
        end
        if (want.timestamp < got.timestamp) begin
          beam_mismatches++;
          ebc_tb_log::error($sformatf("%s: tail never sent %s", name, want.sprint()));
          void'(model.ring.beam_out[f].pop_front());
          continue;
        end
        if (want.timestamp > got.timestamp) begin
          beam_mismatches++;
          ebc_tb_log::error(
              $sformatf("%s: tail sent %s, which the model does not predict", name, got.sprint()));
          void'(beam_seen[f].pop_front());
          continue;
        end
        if (!want.compare(got, why)) begin
          beam_mismatches++;
          ebc_tb_log::error($sformatf(
                            "%s: beam %0d stream %0d unit %0d differs: %s",
                            name,
                            got.beam,
                            got.stream,
                            got.timestamp,
                            why
                            ));
          ebc_tb_log::info($sformatf("%s:   expected %s", name, want.sprint()));
          ebc_tb_log::info($sformatf("%s:   seen     %s", name, got.sprint()));
        end else begin
          beam_matched++;
          beam_matched_units[f][got.timestamp] = 1'b1;
          if (got.payload_beats == 0) beam_headers_matched++;
        end
        if (got.timestamp >= quality_from && got.timestamp < quality_to) begin
          if (got.flags != 0) beam_flagged++;
          if (got.contributors < beam_fewest[f]) beam_fewest[f] = got.contributors;
        end
        void'(model.ring.beam_out[f].pop_front());
        void'(beam_seen[f].pop_front());
      end
    end
  endfunction

  static function longint unsigned dump_key(ebc_ref_packet packet);
    return packet.timestamp * 16 + longint'(packet.chunk);
  endfunction

  // A predicted dump packet that never comes was dropped, which only backpressure allows
  local function void compare_dumps();
    for (int s = 0; s < num_streams; s++) begin
      while (model.num_dumps(
          s
      ) > 0) begin
        ebc_ref_packet packet;
        packet = model.pop_dump(s);
        packet.decode();
        spec_expected[s].push_back(packet);
      end
      while (spec_seen[s].size() > 0 && spec_expected[s].size() > 0) begin
        ebc_ref_packet want;
        ebc_ref_packet got;
        string why;
        int unsigned damaged;
        want = spec_expected[s][0];
        got  = spec_seen[s][0].packet;
        if (dump_key(want) < dump_key(got)) begin
          spec_missing[s]++;
          if (!allow_drops && !allow_spec_drops) begin
            spec_mismatches++;
            ebc_tb_log::error($sformatf(
                              "%s: stream %0d never sent dump packet %s", name, s, want.sprint()));
          end
          void'(spec_expected[s].pop_front());
          continue;
        end
        if (dump_key(want) > dump_key(got)) begin
          spec_mismatches++;
          ebc_tb_log::error($sformatf(
                            "%s: stream %0d sent dump packet %s, which the model does not predict",
                            name,
                            s,
                            got.sprint()
                            ));
          void'(spec_seen[s].pop_front());
          continue;
        end
        if (!want.compare(got, why) && want.frames_kept > 0 &&
            model.streams[s].spectrometer.may_be_damaged(want) &&
            want.compare_damaged(got, why, damaged)) begin
          spec_damaged[s]++;
          damaged_words += damaged;
        end else if (why != "") begin
          spec_mismatches++;
          ebc_tb_log::error($sformatf(
                            "%s: stream %0d dump %0d packet %0d differs: %s",
                            name,
                            s,
                            got.timestamp,
                            got.chunk,
                            why
                            ));
          ebc_tb_log::info($sformatf("%s:   expected %s", name, want.sprint()));
          ebc_tb_log::info($sformatf("%s:   seen     %s", name, got.sprint()));
        end else begin
          spec_matched[s]++;
        end
        void'(spec_expected[s].pop_front());
        void'(spec_seen[s].pop_front());
      end
    end
  endfunction

  // Close the books at a core reset, where predicted packets may be lost
  function void cut(ebc_ref_node next_model);
    step();
    for (int s = 0; s < num_streams; s++) begin
      if (seen[s].size() > 0)
        ebc_tb_log::error($sformatf(
                          "%s: stream %0d sent %0d packets that the model did not predict",
                          name,
                          s,
                          seen[s].size()
                          ));
      if (spec_seen[s].size() > 0)
        ebc_tb_log::error($sformatf(
                          "%s: stream %0d sent %0d dump packets that the model did not predict",
                          name,
                          s,
                          spec_seen[s].size()
                          ));
      discarded += expected[s].size() + spec_expected[s].size();
      expected[s].delete();
      seen[s].delete();
      spec_expected[s].delete();
      spec_seen[s].delete();
      landings[s].delete();
    end
    model = next_model;
  endfunction

  function int unsigned pending();
    int unsigned total;
    total = 0;
    for (int s = 0; s < num_streams; s++)
    if (!still_running[s])
      total += expected[s].size() + seen[s].size() + spec_expected[s].size() + spec_seen[s].size();
    return total;
  endfunction

  function int unsigned total_matched();
    int unsigned total;
    total = 0;
    for (int s = 0; s < num_streams; s++) total += matched[s];
    return total;
  endfunction

  // Final check once every stream has stopped and the pipeline has drained
  function void finish(int unsigned min_per_stream, int unsigned latency_spread);
    step();
    for (int s = 0; s < num_streams; s++) begin
      if (allow_drops && !still_running[s]) begin
        missing[s] += expected[s].size();
        expected[s].delete();
      end
      if (still_running[s]) expected[s].delete();
      if (expected[s].size() > 0)
        ebc_tb_log::error($sformatf(
                          "%s: stream %0d lost %0d predicted packets, first chunk %0d",
                          name,
                          s,
                          expected[s].size(),
                          expected[s][0].timestamp
                          ));
      if (seen[s].size() > 0)
        ebc_tb_log::error($sformatf(
                          "%s: stream %0d sent %0d packets that the model did not predict",
                          name,
                          s,
                          seen[s].size()
                          ));
      if (matched[s] < min_per_stream)
        ebc_tb_log::error($sformatf(
                          "%s: stream %0d matched %0d packets, at least %0d needed",
                          name,
                          s,
                          matched[s],
                          min_per_stream
                          ));
      if (latency_samples[s] > 0) begin
        ebc_tb_log::info($sformatf(
                         "%s: stream %0d latency %0d to %0d core cycles (%0d samples) over %0d chunks",
                         name,
                         s,
                         latency_min[s],
                         latency_max[s],
                         latency_min[s] * 4 / 7,
                         latency_samples[s]
                         ));
        // Packets of other streams may leave first, one packet each at most
        if (latency_max[s] - latency_min[s] > latency_spread + (num_streams - 1) * 15)
          ebc_tb_log::error($sformatf(
                            "%s: stream %0d latency varies by %0d cycles",
                            name,
                            s,
                            latency_max[s] - latency_min[s]
                            ));
      end else if (!sink.ever_stalled && latency_spread > 0) begin
        ebc_tb_log::error($sformatf("%s: stream %0d has no latency measurement", name, s));
      end
    end
    for (int s = 0; s < num_streams; s++) begin
      if ((allow_drops || allow_spec_drops) && !still_running[s]) begin
        spec_missing[s] += spec_expected[s].size();
        spec_expected[s].delete();
      end
      if (still_running[s]) spec_expected[s].delete();
      if (spec_expected[s].size() > 0)
        ebc_tb_log::error($sformatf(
                          "%s: stream %0d lost %0d predicted dump packets, first %s",
                          name,
                          s,
                          spec_expected[s].size(),
                          spec_expected[s][0].sprint()
                          ));
      if (spec_seen[s].size() > 0)
        ebc_tb_log::error($sformatf(
                          "%s: stream %0d sent %0d dump packets that the model did not predict, first %s",
                          name,
                          s,
                          spec_seen[s].size(),
                          spec_seen[s][0].packet.sprint()
                          ));
    end
    for (int f = 0; f < ebc_pkg::NumFlows; f++) begin
      if (beam_seen[f].size() > 0)
        ebc_tb_log::error($sformatf(
                          "%s: beam %0d stream %0d sent %0d packets that the model did not predict, first %s",
                          name,
                          f / 4,
                          f % 4,
                          beam_seen[f].size(),
                          beam_seen[f][0].packet.sprint()
                          ));
      if (model != null && model.ring != null && model.ring.beam_out[f].size() > 0)
        ebc_tb_log::error($sformatf(
                          "%s: beam %0d stream %0d lost %0d predicted packets, first %s",
                          name,
                          f / 4,
                          f % 4,
                          model.ring.beam_out[f].size(),
                          model.ring.beam_out[f][0].sprint()
                          ));
    end
    if (model != null && model.error_count() > 0)
      ebc_tb_log::error($sformatf(
                        "%s: reference model reported %0d errors", name, model.error_count()));
  endfunction
endclass
