// Node model

class ebc_ref_node;
  int unsigned num_streams;
  int unsigned max_log2n;
  int unsigned node_id;
  ebc_ref_input input_buffer;
  ebc_ref_stream streams[];
  bit pushed_any;
  longint unsigned last_count;
  int unsigned errors;

  // Ring state of this node, when it runs in a ring
  ebc_ref_ring_node ring;
  int unsigned handed[4];

  // Predicted event counts since construction
  longint unsigned clamp_count[4], jump_count[4], overflow_frames[4], requant_sat[4];

  function new(int unsigned num_streams = 4, int unsigned max_log2n = 13, int unsigned node_id = 0);
    this.num_streams = num_streams;
    this.max_log2n = max_log2n;
    this.node_id = node_id;
    input_buffer = new();
    streams = new[num_streams];
    foreach (streams[s]) streams[s] = new(s, max_log2n, node_id, input_buffer);
    for (int s = 0; s < 4; s++) begin
      clamp_count[s] = 0;
      handed[s] = 0;
      jump_count[s] = 0;
      overflow_frames[s] = 0;
      requant_sat[s] = 0;
    end
  endfunction

  local function bit bad_stream(int unsigned stream);
    if (stream < num_streams) return 1'b0;
    errors++;
    $error("ebc_ref node: stream %0d does not exist", stream);
    return 1'b1;
  endfunction

  // Mirrors of what software wrote to the node
  function void set_prototype(int unsigned stream, int unsigned k, int unsigned j, int value);
    if (bad_stream(stream)) return;
    streams[stream].prototype[k][j] = value;
  endfunction

  function void set_gain(int unsigned stream, int unsigned bank, int unsigned channel, int re,
                         int im);
    if (bad_stream(stream)) return;
    streams[stream].gain_re[bank][channel] = re;
    streams[stream].gain_im[bank][channel] = im;
  endfunction

  // Start a stopped stream, or change the settings of a running one
  function void start_stream(int unsigned stream, ebc_pkg::stream_cfg_t cfg,
                             longint unsigned start_count);
    if (bad_stream(stream)) return;
    streams[stream].add_event(start_count, 1'b0, cfg);
    if (ring != null) ring.set_stream(stream, start_count, 1'b1, cfg.epoch, cfg.log2n);
  endfunction

  function void stop_stream(int unsigned stream, longint unsigned stop_count);
    if (bad_stream(stream)) return;
    streams[stream].add_event(stop_count, 1'b1, '0);
    if (ring != null) ring.stop_stream(stream, stop_count);
  endfunction

  // Take the ingest sample of one count and produce resampler output count - 144
  function void push(longint unsigned count, bit present, ebc_pkg::cplx8_t samples[4]);
    if (pushed_any && count != last_count + 1) begin
      errors++;
      $error("ebc_ref node: push of count %0d after %0d", count, last_count);
    end
    pushed_any = 1'b1;
    last_count = count;
    input_buffer.store(count, present, samples);
    if (count < ebc_pkg::ResamplerLatency) return;
    foreach (streams[s]) begin
      streams[s].process(count - ebc_pkg::ResamplerLatency);
      clamp_count[s] = streams[s].clamp_count;
      jump_count[s] = streams[s].jump_count;
      overflow_frames[s] = streams[s].overflow_frames;
      requant_sat[s] = streams[s].requant_sat;
    end
    hand_chunks();
  endfunction

  // Give new antenna chunks to the ring, which reads their 8+8 channels
  local function void hand_chunks();
    foreach (streams[s]) begin
      while (handed[s] < streams[s].ready.size()) begin
        if (ring != null) ring.take_chunk(streams[s].ready[handed[s]]);
        handed[s]++;
      end
    end
  endfunction

  function int unsigned num_ready(int unsigned stream);
    if (stream >= num_streams) return 0;
    return streams[stream].ready.size();
  endfunction

  // Predicted spectrometer dump packets and ended integrations
  function int unsigned num_dumps(int unsigned stream);
    if (stream >= num_streams) return 0;
    return streams[stream].spectrometer.dumps.size();
  endfunction

  function ebc_ref_packet pop_dump(int unsigned stream);
    if (stream >= num_streams || streams[stream].spectrometer.dumps.size() == 0) return null;
    return streams[stream].spectrometer.dumps.pop_front();
  endfunction

  function longint unsigned spec_dumps(int unsigned stream);
    if (stream >= num_streams) return 0;
    return streams[stream].spectrometer.dump_count;
  endfunction

  function ebc_ref_packet pop(int unsigned stream);
    if (stream >= num_streams || streams[stream].ready.size() == 0) return null;
    if (handed[stream] > 0) handed[stream]--;
    return streams[stream].ready.pop_front();
  endfunction

  // Model and argument errors seen so far
  function int unsigned error_count();
    int unsigned total;
    total = errors;
    foreach (streams[s]) total += streams[s].errors + streams[s].spectrometer.errors;
    if (ring != null) total += ring.errors;
    return total;
  endfunction
endclass
