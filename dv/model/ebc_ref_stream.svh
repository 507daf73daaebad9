// Stream datapath model

// Ingest samples of the last 1,024 counts
class ebc_ref_input;
  localparam int unsigned Depth = 1024;
  byte sample_re[4][Depth];
  byte sample_im[4][Depth];
  bit filled[Depth];
  longint unsigned tag[Depth];
  bit valid[Depth];

  function void store(longint unsigned count, bit present, ebc_pkg::cplx8_t samples[4]);
    int unsigned slot;
    slot = int'(count % Depth);
    for (int s = 0; s < 4; s++) begin
      sample_re[s][slot] = present ? samples[s].re : 8'sd0;
      sample_im[s][slot] = present ? samples[s].im : 8'sd0;
    end
    filled[slot] = !present;
    tag[slot] = count;
    valid[slot] = 1'b1;
  endfunction

  // Counts never pushed read as filled zeros
  function void fetch(int unsigned stream, longint unsigned count, output int re, output int im,
                      output bit fill);
    int unsigned slot;
    slot = int'(count % Depth);
    if (valid[slot] && tag[slot] == count) begin
      re   = int'(sample_re[stream][slot]);
      im   = int'(sample_im[stream][slot]);
      fill = filled[slot];
    end else begin
      re   = 0;
      im   = 0;
      fill = 1'b1;
    end
  endfunction
endclass

// One resampler output, kept for tests
typedef struct packed {
  logic [63:0] count;
  logic [7:0] stream;
  logic signed [31:0] dint;
  logic [9:0] dfrac;
  logic clamped;
  logic zeroed;
  logic signed [15:0] re;
  logic signed [15:0] im;
  logic delay;
  logic fill;
} ebc_ref_trace_t;

typedef struct packed {
  logic [63:0] at;
  logic stop;
  ebc_pkg::stream_cfg_t cfg;
} ebc_ref_event_t;

class ebc_ref_stream;
  localparam int unsigned ResamplerShift = 6;

  int unsigned id;
  int unsigned max_log2n;
  int unsigned nmax;
  int unsigned node_id;
  ebc_ref_input input_buffer;

  // Software tables
  int prototype[8][];
  int gain_re[2][];
  int gain_im[2][];
  int resampler_coef[];

  // Settings in force and pending
  ebc_ref_event_t events[$];
  bit running;
  ebc_pkg::stream_cfg_t cfg;
  longint unsigned start_count;
  longint unsigned floor_count;

  // Model and resampler
  ebc_ref_model_eval model;
  longint unsigned step_start;
  bit previous_valid;
  longint previous_dint;
  int unsigned zero_left;
  bit [31:0] lfsr;

  // Rotator output history of eight frames
  int history_re[];
  int history_im[];
  bit history_delay[];
  bit history_fill[];
  longint unsigned history_tag[];

  // Frame in progress
  bit in_frame;
  longint unsigned frame_start;
  ebc_pkg::stream_cfg_t frame_cfg;
  longint unsigned frame_floor;

  // Half of a 256-point chunk
  bit half_valid;
  longint unsigned half_start;
  bit [15:0] half_c8[];
  bit [7:0] half_c4[];
  bit [4:0] half_flags;

  ebc_ref_fft fft;
  ebc_ref_spectrometer spectrometer;
  ebc_ref_packet ready[$];
  bit trace_on;
  ebc_ref_trace_t trace[$];
  int unsigned errors;

  longint unsigned clamp_count, jump_count, overflow_frames, requant_sat;

  // Integer slips of one sample away from a frame boundary, up and down
  longint unsigned crossings_up, crossings_down;

  function new(int unsigned id, int unsigned max_log2n, int unsigned node_id,
               ebc_ref_input input_buffer);
    this.id = id;
    this.max_log2n = max_log2n;
    this.nmax = 1 << max_log2n;
    this.node_id = node_id;
    this.input_buffer = input_buffer;
    for (int k = 0; k < 8; k++) prototype[k] = new[nmax];
    resampler_coef = new[ebc_pkg::ResamplerPhases * ebc_pkg::ResamplerTaps];
    for (int b = 0; b < 2; b++) begin
      gain_re[b] = new[nmax * 7 / 8];
      gain_im[b] = new[nmax * 7 / 8];
    end
    history_re = new[8 * nmax];
    history_im = new[8 * nmax];
    history_delay = new[8 * nmax];
    history_fill = new[8 * nmax];
    history_tag = new[8 * nmax];
    foreach (history_tag[i]) history_tag[i] = '1;
    half_c8 = new[224];
    half_c4 = new[224];
    model = new();
    fft = new();
    spectrometer = new(id, max_log2n, node_id);
  endfunction

  local function void fail(string message);
    errors++;
    $error("ebc_ref stream %0d: %s", id, message);
  endfunction

  // Keep settings events in count order
  function void add_event(longint unsigned at, bit stop, ebc_pkg::stream_cfg_t new_cfg);
    ebc_ref_event_t entry;
    int position;
    entry.at   = at;
    entry.stop = stop;
    entry.cfg  = new_cfg;
    position   = events.size();
    while (position > 0 && events[position-1].at > at) position--;
    events.insert(position, entry);
  endfunction

  // Drop the settings event of a cancelled arm
  function bit remove_event(longint unsigned at);
    foreach (events[i]) begin
      if (events[i].at == at) begin
        events.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The settings that land at count next end the spectrometer integration
  local function bit spectrometer_cut(longint unsigned next);
    foreach (events[i]) begin
      if (events[i].at == next)
        return ebc_ref_spectrometer::ends_integration(frame_cfg, events[i].stop, events[i].cfg);
    end
    return 1'b0;
  endfunction

  // Apply the settings events that land at output count n
  local function void apply_events(longint unsigned n);
    while (events.size() > 0 && events[0].at <= n) begin
      ebc_ref_event_t entry;
      entry = events.pop_front();
      if (entry.at < n)
        fail($sformatf("event for count %0d arrived after output %0d", entry.at, n));
      if (entry.stop) begin
        if (in_frame) fail($sformatf("stop at %0d inside a frame", n));
        running  = 1'b0;
        in_frame = 1'b0;
        continue;
      end
      if (entry.cfg.log2n < ebc_pkg::Log2NMin || entry.cfg.log2n > max_log2n) begin
        fail($sformatf("log2n %0d out of range", entry.cfg.log2n));
        continue;
      end
      if (n % (64'd1 << entry.cfg.log2n) != 0)
        fail($sformatf("setting at %0d is not a frame boundary", n));
      if (!running) begin
        running = 1'b1;
        start_count = n;
        floor_count = n;
        previous_valid = 1'b0;
        zero_left = 0;
        lfsr = 32'hACE1_0000 | 32'(id);
        half_valid = 1'b0;
        load_model(entry.cfg, n);
      end else begin
        if (in_frame) fail($sformatf("setting at %0d inside a frame", n));
        if (entry.cfg.log2n != cfg.log2n) begin
          if (n % (64'd1 << cfg.log2n) != 0)
            fail($sformatf("length change at %0d off the old frame", n));
          floor_count = n;
        end
        if (entry.cfg.model_load) load_model(entry.cfg, n);
      end
      cfg = entry.cfg;
    end
  endfunction

  local function void load_model(ebc_pkg::stream_cfg_t new_cfg, longint unsigned n);
    ebc_pkg::diff_t delay_diff[4];
    ebc_pkg::diff_t phase_diff[4];
    for (int i = 0; i < 4; i++) begin
      delay_diff[i] = new_cfg.delay_diff[i];
      phase_diff[i] = new_cfg.phase_diff[i];
    end
    model.load(delay_diff, phase_diff);
    step_start = n;
  endfunction

  // Fractional interpolator, y = sat16(rnd(sum h[dfrac][i] x[n - dint - 12 + i], 6))
  function void interpolate(longint unsigned n, longint dint, int dfrac, output int y_re,
                            output int y_im, output bit tap_fill);
    longint acc_re;
    longint acc_im;
    bit hit;
    acc_re = 0;
    acc_im = 0;
    tap_fill = 1'b0;
    for (int i = 0; i < ebc_pkg::ResamplerTaps; i++) begin
      int re, im;
      bit fill;
      longint h;
      input_buffer.fetch(id, longint'(n) - dint - 12 + i, re, im, fill);
      h = longint'(resampler_coef[dfrac*ebc_pkg::ResamplerTaps+i]);
      acc_re += h * re;
      acc_im += h * im;
      tap_fill |= fill;
    end
    y_re = int'(ebc_ref_dsp::sat(ebc_ref_dsp::rnd(acc_re, ResamplerShift), 16, hit));
    y_im = int'(ebc_ref_dsp::sat(ebc_ref_dsp::rnd(acc_im, ResamplerShift), 16, hit));
  endfunction

  // Produce output n of the resampler and rotator
  function void process(longint unsigned n);
    longint d;
    longint dint;
    longint offset;
    bit clamped;
    bit zeroed;
    int dfrac;
    int x_re, x_im, y_re, y_im;
    bit tap_fill;
    bit [31:0] theta;
    bit [19:0] dither;

    apply_events(n);
    if (!running) return;

    // Step the model every 64 samples
    if (n - step_start == 64) begin
      model.step();
      step_start = n;
    end
    offset = longint'(n - step_start);
    d = model.delay + offset * model.delay_inc;
    dint = d >>> 40;

    // Clamp to the window
    clamped = 1'b0;
    if (dint > ebc_pkg::DelayIntMax) begin
      dint = ebc_pkg::DelayIntMax;
      clamped = 1'b1;
    end
    if (dint < ebc_pkg::DelayIntMin) begin
      dint = ebc_pkg::DelayIntMin;
      clamped = 1'b1;
    end
    if (clamped) clamp_count++;

    // Count slips inside a frame
    if (previous_valid && n % (64'd1 << cfg.log2n) != 0) begin
      if (dint == previous_dint + 1) crossings_up++;
      if (dint == previous_dint - 1) crossings_down++;
    end

    // Detect a jump and zero the refill outputs
    if (previous_valid && (dint - previous_dint > 1 || previous_dint - dint > 1)) begin
      jump_count++;
      zero_left = ebc_pkg::JumpFlagOutputs;
    end
    previous_valid = 1'b1;
    previous_dint = dint;
    zeroed = zero_left > 0;
    if (zeroed) zero_left--;

    // Interpolate over the 24 taps around the integer delay
    dfrac = int'((d >>> (ebc_pkg::DelayFracBits - 10)) & 64'h3FF);
    interpolate(n, dint, dfrac, x_re, x_im, tap_fill);
    if (zeroed) begin
      x_re = 0;
      x_im = 0;
    end

    if (trace_on) begin
      ebc_ref_trace_t record;
      record.count = n;
      record.stream = id[7:0];
      record.dint = 32'(dint);
      record.dfrac = 10'(dfrac);
      record.clamped = clamped;
      record.zeroed = zeroed;
      record.re = 16'(x_re);
      record.im = 16'(x_im);
      record.delay = clamped | zeroed;
      record.fill = tap_fill && !zeroed;
      trace.push_back(record);
    end

    // Rotate by the model phase and dither
    theta  = model.phase + 32'(offset) * model.phase_inc;
    dither = cfg.dither ? lfsr[19:0] : 20'd0;
    ebc_ref_dsp::rotate(x_re, x_im, theta, dither, y_re, y_im);
    lfsr = ebc_ref_dsp::lfsr_next(lfsr);

    store(n, y_re, y_im, clamped | zeroed, tap_fill && !zeroed);
  endfunction

  // Keep the sample and close a frame on its last sample
  local function void store(longint unsigned n, int re, int im, bit delay, bit fill);
    int unsigned slot;
    longint unsigned length;
    slot = int'(n % (8 * nmax));
    history_re[slot] = re;
    history_im[slot] = im;
    history_delay[slot] = delay;
    history_fill[slot] = fill;
    history_tag[slot] = n;

    length = 64'd1 << cfg.log2n;
    if (!in_frame && n % length == 0) begin
      in_frame = 1'b1;
      frame_start = n;
      frame_cfg = cfg;
      frame_floor = floor_count;
    end
    if (in_frame && n == frame_start + length - 1) begin
      in_frame = 1'b0;
      compute_frame();
    end
  endfunction

  // Polyphase sum, FFT and channel stage of one frame
  local function void compute_frame();
    int unsigned m;
    int unsigned n;
    int unsigned stride;
    int unsigned kept;
    bit refill, fill, delay, overflow, hit;
    bit [15:0] c8[];
    bit [7:0] c4[];
    bit saturated[];
    bit [4:0] flags;
    longint unsigned first;

    m = frame_cfg.log2n;
    n = 1 << m;
    stride = nmax / n;
    kept = n * 7 / 8;

    // Frame flags
    refill = frame_start - frame_floor < 7 * longint'(n);
    fill = 1'b0;
    delay = 1'b0;
    first = (frame_start >= 7 * longint'(n)) ? frame_start - 7 * longint'(n) : 0;
    for (longint unsigned c = first; c < frame_start + n; c++) begin
      int unsigned slot;
      if (c < frame_floor) continue;
      slot = int'(c % (8 * nmax));
      if (history_tag[slot] != c) begin
        fail($sformatf("history lost count %0d", c));
        continue;
      end
      fill |= history_fill[slot];
      delay |= history_delay[slot];
    end

    // Polyphase front end
    overflow = 1'b0;
    fft.re   = new[n];
    fft.im   = new[n];
    for (int unsigned b = 0; b < n; b++) begin
      longint acc_re;
      longint acc_im;
      acc_re = 0;
      acc_im = 0;
      for (int k = 0; k < 8; k++) begin
        longint signed_count;
        int unsigned slot;
        signed_count = longint'(frame_start) + (k - 7) * longint'(n) + b;
        if (signed_count < longint'(frame_floor)) continue;
        slot = int'(longint'(signed_count) % (8 * nmax));
        acc_re += longint'(prototype[k][b*stride]) * history_re[slot];
        acc_im += longint'(prototype[k][b*stride]) * history_im[slot];
      end
      fft.re[b] = int'(ebc_ref_dsp::sat(ebc_ref_dsp::rnd(acc_re, ebc_pkg::PfbShift), 18, hit));
      overflow |= hit;
      fft.im[b] = int'(ebc_ref_dsp::sat(ebc_ref_dsp::rnd(acc_im, ebc_pkg::PfbShift), 18, hit));
      overflow |= hit;
    end

    fft.run(m, frame_cfg.fft_scale);
    overflow |= fft.overflow;
    if (overflow) overflow_frames++;
    flags = {1'b0, overflow, delay, fill, refill};

    // Kept channels, gain and requantization
    c8 = new[kept];
    c4 = new[kept];
    saturated = new[kept];
    for (int unsigned c = 0; c < kept; c++) begin
      int unsigned bin;
      int unsigned address;
      longint x_re, x_im, g_re, g_im, z_re, z_im;
      longint q8_re, q8_im, q4_re, q4_im;
      bit sat_re, sat_im;
      bin = (c + n - 7 * n / 16) % n;
      address = ebc_ref_dsp::bitrev(bin, m);
      x_re = fft.re[address];
      x_im = fft.im[address];
      g_re = gain_re[frame_cfg.gain_bank][c];
      g_im = gain_im[frame_cfg.gain_bank][c];
      z_re = x_re * g_re - x_im * g_im;
      z_im = x_re * g_im + x_im * g_re;
      q8_re = ebc_ref_dsp::sat(ebc_ref_dsp::rnd(z_re, ebc_pkg::GainShift8), 8, sat_re);
      q8_im = ebc_ref_dsp::sat(ebc_ref_dsp::rnd(z_im, ebc_pkg::GainShift8), 8, sat_im);
      if (sat_re || sat_im) requant_sat++;
      saturated[c] = sat_re || sat_im;
      q4_re = ebc_ref_dsp::sat(ebc_ref_dsp::rnd(z_re, ebc_pkg::GainShift4), 4, hit);
      q4_im = ebc_ref_dsp::sat(ebc_ref_dsp::rnd(z_im, ebc_pkg::GainShift4), 4, hit);
      c8[c] = {q8_im[7:0], q8_re[7:0]};
      c4[c] = {q4_im[3:0], q4_re[3:0]};
    end

    spectrometer.take_frame(frame_start, frame_cfg, flags, c8, saturated,
                            spectrometer_cut(frame_start + n));

    // Cut into chunks
    if (n >= ebc_pkg::ChunkSamples) begin
      for (int unsigned j = 0; j < n / ebc_pkg::ChunkSamples; j++) begin
        emit(frame_start + j * ebc_pkg::ChunkSamples, j, flags, c8, c4, j * ebc_pkg::ChunkChannels);
      end
    end else if ((frame_start / n) % 2 == 0) begin
      half_valid = 1'b1;
      half_start = frame_start;
      half_flags = flags;
      for (int unsigned c = 0; c < kept; c++) begin
        half_c8[c] = c8[c];
        half_c4[c] = c4[c];
      end
    end else begin
      bit [15:0] pair_c8[];
      bit [ 7:0] pair_c4[];
      if (!half_valid || half_start + n != frame_start) begin
        fail($sformatf("256-point frame at %0d has no even partner", frame_start));
        return;
      end
      pair_c8 = new[2 * kept];
      pair_c4 = new[2 * kept];
      for (int unsigned c = 0; c < kept; c++) begin
        pair_c8[c] = half_c8[c];
        pair_c4[c] = half_c4[c];
        pair_c8[kept+c] = c8[c];
        pair_c4[kept+c] = c4[c];
      end
      half_valid = 1'b0;
      emit(half_start, 0, half_flags | flags, pair_c8, pair_c4, 0);
    end
  endfunction

  // Build one antenna packet
  local function void emit(longint unsigned timestamp, int unsigned chunk, bit [4:0] flags,
                           bit [15:0] c8[], bit [7:0] c4[], int unsigned first);
    ebc_ref_packet packet;
    packet = new();
    packet.kind = ebc_pkg::PktAntenna;
    packet.fmt = (frame_cfg.out_fmt == ebc_pkg::FmtC4) ? 1 : 0;
    packet.stream = id;
    packet.beam = 0;
    packet.log2n = frame_cfg.log2n;
    packet.timestamp = timestamp;
    packet.epoch = frame_cfg.epoch;
    packet.node = node_id;
    packet.chunk = chunk;
    packet.flags = flags;
    packet.contributors = 0;
    packet.payload_beats = packet.fmt == 1 ? ebc_pkg::AntennaBeatsC4 : ebc_pkg::AntennaBeatsC8;
    packet.frames = 0;
    packet.beats.push_back(packet.encode_header());
    for (int unsigned b = 0; b < packet.payload_beats; b++) begin
      bit [511:0] beat;
      beat = '0;
      if (packet.fmt == 1) begin
        for (int unsigned i = 0; i < 64; i++) beat[8*i+:8] = c4[first+64*b+i];
      end else begin
        for (int unsigned i = 0; i < 32; i++) beat[16*i+:16] = c8[first+32*b+i];
      end
      packet.beats.push_back(beat);
    end
    packet.keep_local(c8, first);
    ready.push_back(packet);
  endfunction
endclass
